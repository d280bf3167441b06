// Fair queuing tags

module pl_arb_tags
  import pl_pkg::*;
  import pl_ingress_pkg::*;
  import pl_arb_step_pkg::*;
(
    input  logic                                                          clk,
    input  logic                                                          rst_n,
    input  logic          [   NUM_PORTS-1:0][    WEIGHT_W-1:0]            cfg_port_weight,
    input  pl_arb_grant_t [NUM_SESSIONS-1:0]                              grant_tags_land,
    output logic          [   NUM_PORTS-1:0][NUM_SESSIONS-1:0][TAG_W-1:0] tags_request_finish,
    output logic          [NUM_SESSIONS-1:0][       TAG_W-1:0]            tags_request_virtual
);

  localparam int unsigned SweepPhases = 4;
  localparam int unsigned PhaseW = $clog2(SweepPhases);
  localparam logic [1:0] ClampBand = 2'b01;
  localparam logic [TAG_W-1:0] PriorityLead = TAG_W'(1) << (TAG_W - 4);
  localparam int unsigned StepShift = STEP_TABLE_TAG_W - TAG_W;

  logic [NUM_PORTS-1:0][STEP_W-1:0] port_step_q;
  logic [NUM_PORTS-1:0][NUM_SESSIONS-1:0][TAG_W-1:0] finish_q;
  logic [NUM_SESSIONS-1:0][TAG_W-1:0] virtual_q;
  logic [LANDING_DELAY-1:0][NUM_SESSIONS-1:0][TAG_W-1:0] virtual_history_q;
  logic [PhaseW-1:0] sweep_phase_q;

  logic [NUM_SESSIONS-1:0][TAG_W-1:0] land_finish;
  logic [NUM_SESSIONS-1:0][TAG_W-1:0] land_virtual_next;
  logic [NUM_SESSIONS-1:0][TAG_W-1:0] land_finish_next;
  logic [NUM_SESSIONS-1:0][CHARGE_W-1:0] land_charge;
  logic [NUM_SESSIONS-1:0] land_order;
  logic [NUM_PORTS-1:0][NUM_SESSIONS-1:0] land_write;
  logic [NUM_PORTS-1:0][NUM_SESSIONS-1:0] clamp_write;

  // Look up steps, a weight change takes effect one cycle later. A narrower tag takes
  // the table shifted down, which keeps every tag bound at the same fraction of the range
  // and needs 12 tag bits or more to keep every step above zero.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_step_q <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        port_step_q[port] <= STEP_TABLE[cfg_port_weight[port]] >> StepShift;
      end
    end
  end

  // Charge landed grants
  for (genvar session = 0; session < NUM_SESSIONS; session++) begin : g_land
    logic [TAG_W-1:0] finish_offset;
    logic [TAG_W-1:0] finish_plus;
    logic [TAG_W-1:0] virtual_plus;
    logic             finish_behind;
    logic [TAG_W-1:0] lead_room;
    logic             lead_full;
    logic [TAG_W-1:0] word_start;
    logic [TAG_W-1:0] word_offset;

    assign land_charge[session] = (grant_tags_land[session].source_queue == QUEUE_CANCEL) ?
        CHARGE_W'(port_step_q[grant_tags_land[session].port]) << 1 :
        CHARGE_W'(port_step_q[grant_tags_land[session].port]) << 2;
    assign land_finish[session] = finish_q[grant_tags_land[session].port][session];

    // Both sums are formed before the start tag is known
    assign finish_offset = land_finish[session] - virtual_q[session];
    assign finish_behind = finish_offset[TAG_W-1];
    assign finish_plus = land_finish[session] + TAG_W'(land_charge[session]);
    assign virtual_plus = virtual_q[session] + TAG_W'(land_charge[session]);
    assign land_finish_next[session] = finish_behind ? virtual_plus : finish_plus;

    // Drop a priority charge that would put the finish tag more than PriorityLead ahead of
    // the virtual time. Priority grants do not move the virtual time, so without the limit
    // a cancel-only port would run its tag far enough ahead to wrap.
    assign lead_room = PriorityLead - TAG_W'(land_charge[session]);
    assign lead_full = grant_tags_land[session].message_class == CLASS_PRIORITY &&
        !finish_behind && finish_offset > lead_room;

    // Virtual time follows the start tag the winning order-class word carried and never
    // moves back. A stale copy can land with its port's finish tag far ahead, and taking
    // that as the start would clamp every other backlogged port up to it. The word's
    // start tag is its offset from the virtual time of its formation cycle.
    assign land_order[session] = grant_tags_land[session].valid &&
        grant_tags_land[session].message_class == CLASS_ORDER;
    assign word_start = virtual_history_q[LANDING_DELAY-1][session] +
        TAG_W'(grant_tags_land[session].offset);
    assign word_offset = word_start - virtual_q[session];
    assign land_virtual_next[session] = word_offset[TAG_W-1] ? virtual_q[session] : word_start;

    for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
      assign land_write[port][session] = grant_tags_land[session].valid && !lead_full &&
          grant_tags_land[session].port == PORT_W'(port);
    end
  end

  // Clamp finish tags that fall 2^22 behind, a quarter of the ports per cycle. The
  // virtual time never passes the largest finish tag, which leads it by less than
  // PriorityLead plus eleven charges of 2^18 (15 * 2^18). So the virtual time moves less
  // than 2^22 in the four cycles between visits, and no pair reaches 2^23 behind and
  // wraps to look ahead.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_phase_q <= '0;
    end else begin
      sweep_phase_q <= sweep_phase_q + 1'b1;
    end
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_clamp_port
    for (genvar session = 0; session < NUM_SESSIONS; session++) begin : g_clamp_session
      logic [TAG_W-1:0] behind;

      assign behind = virtual_q[session] - finish_q[port][session];
      assign clamp_write[port][session] = sweep_phase_q == PhaseW'(port % SweepPhases) &&
          behind[TAG_W-1-:2] == ClampBand;
    end
  end

  // Tag registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      finish_q <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        for (int session = 0; session < NUM_SESSIONS; session++) begin
          if (land_write[port][session]) begin
            finish_q[port][session] <= land_finish_next[session];
          end else if (clamp_write[port][session]) begin
            finish_q[port][session] <= virtual_q[session];
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      virtual_q <= '0;
    end else begin
      for (int session = 0; session < NUM_SESSIONS; session++) begin
        if (land_order[session]) begin
          virtual_q[session] <= land_virtual_next[session];
        end
      end
    end
  end

  // Keep the virtual time of the cycles whose words are still in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      virtual_history_q <= '0;
    end else begin
      virtual_history_q <= {virtual_history_q[LANDING_DELAY-2:0], virtual_q};
    end
  end

  assign tags_request_finish  = finish_q;
  assign tags_request_virtual = virtual_q;

endmodule

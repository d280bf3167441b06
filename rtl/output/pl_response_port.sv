// Response port queue

module pl_response_port
  import pl_pkg::*;
#(
    parameter int unsigned NUM_SOURCES = 1 + NUM_SESSIONS
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      lane_valid,
    input  pl_rsp_t                   lane_rsp,
    input  logic    [NUM_SOURCES-1:0] source_valid,
    output logic    [NUM_SOURCES-1:0] source_ready,
    input  pl_rsp_t [NUM_SOURCES-1:0] source_rsp,
    output logic                      credit,
    output logic                      response_tvalid,
    input  logic                      response_tready,
    output logic    [     BEAT_W-1:0] response_tdata,
    output logic                      response_tlast
);

  localparam int unsigned SOURCE_W = $clog2(NUM_SOURCES);
  localparam int unsigned SOURCE_SLOTS = 2 ** SOURCE_W;

  logic    [   SOURCE_W-1:0] last_grant_q;
  logic    [NUM_SOURCES-1:0] grant;
  logic    [SOURCE_SLOTS-1:0] source_valid_padded;
  logic                      push;
  pl_rsp_t                   push_data;
  pl_rsp_t                   head;
  logic                      queue_empty;

  logic                      out_valid_q;
  logic    [     BEAT_W-1:0] out_data_q;
  logic                      out_last_q;
  logic                      beat_index_q;
  logic                      credit_q;
  logic                      out_free;
  logic                      beat_load;
  logic                      pop;

  // Pad the requests to a power of two so that no read passes the end
  assign source_valid_padded = SOURCE_SLOTS'(source_valid);

  // Grant one other source round robin when the lane is not writing
  always_comb begin
    int candidate;
    logic [SOURCE_W-1:0] candidate_index;
    grant = '0;
    for (int offset = NUM_SOURCES; offset >= 1; offset--) begin
      candidate = int'(last_grant_q) + offset;
      if (candidate >= NUM_SOURCES) begin
        candidate -= NUM_SOURCES;
      end
      candidate_index = SOURCE_W'(unsigned'(candidate));
      if (source_valid_padded[candidate_index]) begin
        grant = '0;
        grant[candidate] = 1'b1;
      end
    end
  end

  assign source_ready = lane_valid ? '0 : grant;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_grant_q <= '0;
    end else if (|source_ready) begin
      for (int s = 0; s < NUM_SOURCES; s++) begin
        if (grant[s]) begin
          last_grant_q <= SOURCE_W'(s);
        end
      end
    end
  end

  // Write the lane reject or the granted source
  always_comb begin
    push_data = lane_rsp;
    for (int s = 0; s < NUM_SOURCES; s++) begin
      if (!lane_valid && grant[s]) begin
        push_data = source_rsp[s];
      end
    end
  end

  assign push = lane_valid || (|source_ready);

  pl_fifo #(
      .WIDTH($bits(pl_rsp_t)),
      .DEPTH(RESPONSE_CREDITS)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push),
      .push_data(push_data),
      .pop      (pop),
      .pop_data (head),
      .empty    (queue_empty),
      .full     (),
      .count    ()
  );

  // Send each response as two beats
  assign out_free = !out_valid_q || response_tready;
  assign beat_load = out_free && !queue_empty;
  assign pop = beat_load && beat_index_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_index_q <= 1'b0;
    end else if (beat_load) begin
      beat_index_q <= !beat_index_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (out_free) begin
      out_valid_q <= beat_load;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_last_q <= 1'b0;
    end else if (beat_load) begin
      out_last_q <= beat_index_q;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_load) begin
      out_data_q <= pl_rsp_beat(head, beat_index_q);
    end
  end

  assign response_tvalid = out_valid_q;
  assign response_tdata  = out_data_q;
  assign response_tlast  = out_last_q;

  // Return the framer credit the cycle after the last beat is taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= 1'b0;
    end else begin
      credit_q <= out_valid_q && response_tready && out_last_q;
    end
  end

  assign credit = credit_q;

endmodule

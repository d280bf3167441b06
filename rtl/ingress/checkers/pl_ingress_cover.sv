// Admission arbiter cover points

module pl_ingress_cover
  import pl_pkg::*;
  import pl_ingress_pkg::*;
#(
    localparam int unsigned CREDIT_W = $clog2(SESSION_CREDITS + 1)
) (
    input logic                                                       clk,
    input logic                                                       rst_n,
    input logic          [   NUM_PORTS-1:0][     DEPTH_W-1:0]         cfg_cancel_depth,
    input logic          [   NUM_PORTS-1:0]                           frm_arb_order_valid,
    input logic          [   NUM_PORTS-1:0]                           frm_arb_cancel_valid,
    input logic          [   NUM_PORTS-1:0][     DEPTH_W-1:0]         bucket_tokens,
    input logic          [   NUM_PORTS-1:0]                           bucket_refund,
    input logic          [NUM_SESSIONS-1:0][    CREDIT_W-1:0]         credit_free,
    input logic          [NUM_SESSIONS-1:0]                           credit_take,
    input logic          [NUM_SESSIONS-1:0]                           arb_lane_gate_grant,
    input pl_arb_grant_t [NUM_SESSIONS-1:0]                           grant_land,
    input pl_arb_word_t  [ MERGE_WORDS-1:0]                           merged_words,
    input logic          [ MERGE_WORDS-1:0]                           word_request,
    input logic          [ MERGE_WORDS-1:0]                           word_priority,
    input logic          [ MERGE_WORDS-1:0]                           word_match,
    input logic          [NUM_SESSIONS-1:0][ MERGE_WORDS-1:0]         inserter_below,
    input logic          [NUM_SESSIONS-1:0][ MERGE_WORDS-1:0]         candidate,
    input logic          [NUM_SESSIONS-1:0][ MERGE_WORDS-1:0]         pick,
    input logic          [NUM_SESSIONS-1:0]                           credit_ready,
    input logic          [   NUM_PORTS-1:0][NUM_SESSIONS-1:0]         tag_land_write,
    input logic          [NUM_SESSIONS-1:0][       TAG_W-1:0]         tag_land_finish_next,
    input logic          [   NUM_PORTS-1:0][NUM_SESSIONS-1:0][TAG_W-1:0] tag_finish,
    input logic          [NUM_SESSIONS-1:0]                           tag_land_order,
    input logic          [NUM_SESSIONS-1:0][       TAG_W-1:0]         tag_land_virtual_next,
    input logic          [NUM_SESSIONS-1:0][       TAG_W-1:0]         tag_virtual,
    input logic          [   NUM_PORTS-1:0][NUM_SESSIONS-1:0]         tag_clamp_write
);

  logic cancel_beats_order;
  logic stale_skipped;
  logic stale_dropped;
  logic bucket_empty;
  logic cancel_at_order_class;
  logic priority_granted;
  logic finish_wrap;
  logic virtual_wrap;
  logic credit_out;
  logic gate_with_grant;

  // Outcomes of the grant stage per session
  always_comb begin
    cancel_beats_order = 1'b0;
    stale_skipped = 1'b0;
    stale_dropped = 1'b0;
    for (int session = 0; session < NUM_SESSIONS; session++) begin
      logic [MERGE_WORDS-1:0] stale;
      for (int position = 0; position < MERGE_WORDS; position++) begin
        stale[position] = word_request[position] && !word_match[position] &&
            merged_words[position].key.session == SESSION_W'(session) &&
            inserter_below[session][position];
      end
      if ((|(pick[session] & word_priority)) && (|(candidate[session] & ~word_priority))) begin
        cancel_beats_order = 1'b1;
      end
      if ((|pick[session]) && (|(stale & (pick[session] - 1'b1)))) begin
        stale_skipped = 1'b1;
      end
      if (!(|pick[session]) && credit_ready[session] && (|stale)) begin
        stale_dropped = 1'b1;
      end
    end
  end

  // Cancel buckets and classes of landed grants
  always_comb begin
    bucket_empty = 1'b0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (frm_arb_cancel_valid[port] && cfg_cancel_depth[port] != '0 &&
          bucket_tokens[port] == '0) begin
        bucket_empty = 1'b1;
      end
    end
  end

  always_comb begin
    cancel_at_order_class = 1'b0;
    priority_granted = 1'b0;
    credit_out = 1'b0;
    gate_with_grant = 1'b0;
    for (int session = 0; session < NUM_SESSIONS; session++) begin
      if (grant_land[session].valid && grant_land[session].source_queue == QUEUE_CANCEL &&
          grant_land[session].message_class == CLASS_ORDER) begin
        cancel_at_order_class = 1'b1;
      end
      if (grant_land[session].valid && grant_land[session].message_class == CLASS_PRIORITY) begin
        priority_granted = 1'b1;
      end
      if (credit_free[session] == '0) begin
        credit_out = 1'b1;
      end
      if (arb_lane_gate_grant[session] && credit_take[session]) begin
        gate_with_grant = 1'b1;
      end
    end
  end

  // Tags that wrap past 2^24 as grants land
  always_comb begin
    finish_wrap  = 1'b0;
    virtual_wrap = 1'b0;
    for (int session = 0; session < NUM_SESSIONS; session++) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (tag_land_write[port][session] &&
            tag_land_finish_next[session] < tag_finish[port][session]) begin
          finish_wrap = 1'b1;
        end
      end
      if (tag_land_order[session] && tag_land_virtual_next[session] < tag_virtual[session]) begin
        virtual_wrap = 1'b1;
      end
    end
  end

  cover_cancel_beats_order: cover property (@(posedge clk) disable iff (!rst_n)
      cancel_beats_order);
  cover_priority_cancel_granted: cover property (@(posedge clk) disable iff (!rst_n)
      priority_granted);
  cover_priority_token_refunded: cover property (@(posedge clk) disable iff (!rst_n)
      |bucket_refund);
  cover_cancel_bucket_empty: cover property (@(posedge clk) disable iff (!rst_n)
      bucket_empty);
  cover_cancel_at_order_class: cover property (@(posedge clk) disable iff (!rst_n)
      cancel_at_order_class);
  cover_grant_stale_skipped: cover property (@(posedge clk) disable iff (!rst_n)
      stale_skipped);
  cover_grant_stale_dropped: cover property (@(posedge clk) disable iff (!rst_n)
      stale_dropped);
  cover_session_credit_out: cover property (@(posedge clk) disable iff (!rst_n)
      credit_out);
  cover_gate_cancel_with_grant: cover property (@(posedge clk) disable iff (!rst_n)
      gate_with_grant);
  cover_finish_tag_wrap: cover property (@(posedge clk) disable iff (!rst_n)
      finish_wrap && $countones(frm_arb_order_valid) > 1);
  cover_virtual_time_wrap: cover property (@(posedge clk) disable iff (!rst_n)
      virtual_wrap && $countones(frm_arb_order_valid) > 1);
  cover_finish_tag_clamped: cover property (@(posedge clk) disable iff (!rst_n)
      |tag_clamp_write);

endmodule

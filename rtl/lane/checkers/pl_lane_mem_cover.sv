// Memory protection cover points

module pl_lane_mem_cover
  import pl_pkg::*;
  import pl_lane_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input logic          valid_s7,
    input pl_lane_op_t   op_s7,
    input logic          mem_event_valid,
    input pl_mem_event_t mem_event,
    input logic          entry_fixed_s6,
    input logic          entry_free_s6,
    input pl_inject_t    inject,
    input logic          inject_done
);

  // Operation kinds as the memory events see them, one cycle after the decision
  logic    message;
  pl_msg_t msg;
  logic    corrected;
  logic    uncorrectable;

  assign message = valid_s7 && op_s7.source == SRC_MESSAGE;
  assign msg = op_s7.payload.msg;
  assign corrected = mem_event_valid && mem_event.corrected != '0;
  assign uncorrectable = mem_event_valid && mem_event.uncorrectable != '0;

  logic kind_new;
  logic kind_replace;
  logic kind_cancel;
  logic kind_record;
  logic kind_unwind;
  logic kind_report;
  logic kind_walk;
  logic kind_table;
  logic kind_scrub;

  assign kind_new = message && msg.mtype == MSG_NEW;
  assign kind_replace = message && msg.mtype == MSG_REPLACE;
  assign kind_cancel = message && msg.mtype == MSG_CANCEL;
  assign kind_record = valid_s7 && op_s7.source == SRC_DROPCOPY;
  assign kind_unwind = valid_s7 && op_s7.source == SRC_UNWIND;
  assign kind_report = valid_s7 && op_s7.source == SRC_DEADLINE;
  assign kind_walk = valid_s7 && op_s7.source == SRC_WALK;
  assign kind_table = valid_s7 && op_s7.source == SRC_TABLE;
  assign kind_scrub = valid_s7 && op_s7.source == SRC_SCRUB;

  // Corrected words, by operation kind
  cover_new_corrected :
  cover property (@(posedge clk) disable iff (!rst_n) kind_new && corrected);
  cover_replace_corrected :
  cover property (@(posedge clk) disable iff (!rst_n) kind_replace && corrected);
  cover_cancel_corrected :
  cover property (@(posedge clk) disable iff (!rst_n) kind_cancel && corrected);
  cover_record_corrected :
  cover property (@(posedge clk) disable iff (!rst_n) kind_record && corrected);
  cover_unwind_corrected :
  cover property (@(posedge clk) disable iff (!rst_n) kind_unwind && corrected);
  cover_report_corrected :
  cover property (@(posedge clk) disable iff (!rst_n) kind_report && corrected);
  cover_walk_corrected :
  cover property (@(posedge clk) disable iff (!rst_n) kind_walk && corrected);
  cover_table_corrected :
  cover property (@(posedge clk) disable iff (!rst_n) kind_table && corrected);
  cover_scrub_corrected :
  cover property (@(posedge clk) disable iff (!rst_n) kind_scrub && corrected);

  // Uncorrectable words, by operation kind
  cover_new_uncorrectable :
  cover property (@(posedge clk) disable iff (!rst_n) kind_new && uncorrectable);
  cover_replace_uncorrectable :
  cover property (@(posedge clk) disable iff (!rst_n) kind_replace && uncorrectable);
  cover_cancel_uncorrectable :
  cover property (@(posedge clk) disable iff (!rst_n) kind_cancel && uncorrectable);
  cover_record_uncorrectable :
  cover property (@(posedge clk) disable iff (!rst_n) kind_record && uncorrectable);
  cover_unwind_uncorrectable :
  cover property (@(posedge clk) disable iff (!rst_n) kind_unwind && uncorrectable);
  cover_report_uncorrectable :
  cover property (@(posedge clk) disable iff (!rst_n) kind_report && uncorrectable);
  cover_walk_uncorrectable :
  cover property (@(posedge clk) disable iff (!rst_n) kind_walk && uncorrectable);
  cover_table_uncorrectable :
  cover property (@(posedge clk) disable iff (!rst_n) kind_table && uncorrectable);
  cover_scrub_uncorrectable :
  cover property (@(posedge clk) disable iff (!rst_n) kind_scrub && uncorrectable);

  // Free-list words met by a new order
  cover_free_list_corrected :
  cover property (@(posedge clk) disable iff (!rst_n)
      kind_new && mem_event_valid && mem_event.corrected[MEM_FREE]);
  cover_free_list_uncorrectable :
  cover property (@(posedge clk) disable iff (!rst_n)
      kind_new && mem_event_valid && mem_event.uncorrectable[MEM_FREE]);

  // A corrected free entry left as it is
  cover_free_entry_not_written_back :
  cover property (@(posedge clk) disable iff (!rst_n) entry_fixed_s6 && entry_free_s6);

  // Injection into each table of this lane
  cover_inject_slot :
  cover property (@(posedge clk) disable iff (!rst_n) inject_done && inject.table_id == MEM_SLOT);
  cover_inject_entry :
  cover property (@(posedge clk) disable iff (!rst_n) inject_done && inject.table_id == MEM_ENTRY);
  cover_inject_free_list :
  cover property (@(posedge clk) disable iff (!rst_n) inject_done && inject.table_id == MEM_FREE);

endmodule

// Scrub selection cover points

module pl_lane_scrub_cover
  import pl_pkg::*;
  import pl_lane_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    input logic        [NUM_LANES-1:0]          seq_lane_valid_s0,
    input pl_lane_op_t [NUM_LANES-1:0]          seq_lane_op_s0,
    input logic        [NUM_LANES-1:0]          scrub_take,
    input logic        [NUM_LANES-1:0]          scrub_urgent,
    input logic        [NUM_LANES-1:0]          scrub_pass
);

  logic [NUM_LANES-1:0] scrub_s0;
  logic [NUM_LANES-1:0] other_s0;

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_kind
    assign scrub_s0[l] = seq_lane_valid_s0[l] && seq_lane_op_s0[l].source == SRC_SCRUB;
    assign other_s0[l] = seq_lane_valid_s0[l] && seq_lane_op_s0[l].source != SRC_SCRUB;
  end

  // Urgent reads taken ahead of strategy messages, in each lane
  cover_scrub_urgent_lane0 :
  cover property (@(posedge clk) disable iff (!rst_n) scrub_take[0] && scrub_urgent[0]);
  cover_scrub_urgent_lane1 :
  cover property (@(posedge clk) disable iff (!rst_n) scrub_take[1] && scrub_urgent[1]);

  // A scrub read beside an operation of the other lane, and beside the other scrub read
  cover_scrub_paired_lane0 :
  cover property (@(posedge clk) disable iff (!rst_n) scrub_s0[0] && other_s0[1]);
  cover_scrub_paired_lane1 :
  cover property (@(posedge clk) disable iff (!rst_n) scrub_s0[1] && other_s0[0]);
  cover_scrub_both_lanes :
  cover property (@(posedge clk) disable iff (!rst_n) scrub_s0 == '1);

  // A completed pass in each lane
  cover_scrub_pass_lane0 :
  cover property (@(posedge clk) disable iff (!rst_n) scrub_pass[0]);
  cover_scrub_pass_lane1 :
  cover property (@(posedge clk) disable iff (!rst_n) scrub_pass[1]);

endmodule

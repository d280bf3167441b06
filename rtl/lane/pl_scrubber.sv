// Lane scrubber

module pl_scrubber
  import pl_pkg::*;
#(
    parameter int unsigned SLOT_DEPTH   = NUM_SLOTS,
    parameter int unsigned HANDLE_DEPTH = NUM_HANDLES
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                init_done,
    input  logic [        31:0] cfg_scrub_interval,
    input  logic                seq_scrub_take,
    output logic                scrub_seq_valid,
    output logic                scrub_seq_urgent,
    output logic                scrub_seq_last,
    output logic [HANDLE_W-2:0] scrub_seq_index,
    output logic [  SLOT_W-2:0] scrub_seq_slot_index
);

  localparam int unsigned READS = ((SLOT_DEPTH > HANDLE_DEPTH) ? SLOT_DEPTH : HANDLE_DEPTH) / 2;
  localparam int unsigned SLOT_WORDS = SLOT_DEPTH / 2;
  localparam int unsigned INDEX_W = HANDLE_W - 1;
  localparam int unsigned SLOT_INDEX_W = SLOT_W - 1;
  localparam int unsigned AGE_W = 5;
  localparam logic [INDEX_W-1:0] LAST_INDEX = INDEX_W'(READS - 1);
  localparam logic [SLOT_INDEX_W-1:0] LAST_SLOT = SLOT_INDEX_W'(SLOT_WORDS - 1);

  logic [            31:0] count_q;
  logic [            31:0] count_next;
  logic                    due;
  logic                    due_q;
  logic                    offered_q;
  logic [       AGE_W-1:0] age_q;
  logic [     INDEX_W-1:0] index_q;
  logic [     INDEX_W-1:0] index_next;
  logic [SLOT_INDEX_W-1:0] slot_q;
  logic                    last_q;

  // Count from initialization. A count at or above the interval falls due too, so that a
  // lowered interval takes effect at once instead of after the count wraps.
  assign count_next = count_q + 1'b1;
  assign due = cfg_scrub_interval != '0 && count_next >= cfg_scrub_interval;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      due_q   <= 1'b0;
    end else if (init_done) begin
      count_q <= due ? '0 : count_next;
      due_q   <= due;
    end
  end

  // Offer one read at a time. A read due while the one before is offered is dropped.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offered_q <= 1'b0;
    end else if (offered_q ? seq_scrub_take : due_q) begin
      offered_q <= !offered_q;
    end
  end

  // Age the offer up to 16 cycles, from which it is urgent
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_q <= '0;
    end else if (!offered_q || seq_scrub_take) begin
      age_q <= '0;
    end else if (!age_q[AGE_W-1]) begin
      age_q <= age_q + 1'b1;
    end
  end

  // Step through the pass. The slot word wraps on its own and restarts with the pass.
  assign index_next = last_q ? '0 : index_q + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      index_q <= '0;
      slot_q  <= '0;
      last_q  <= LAST_INDEX == '0;
    end else if (seq_scrub_take) begin
      index_q <= index_next;
      slot_q  <= (last_q || slot_q == LAST_SLOT) ? '0 : slot_q + 1'b1;
      last_q  <= index_next == LAST_INDEX;
    end
  end

  assign scrub_seq_valid = offered_q;
  assign scrub_seq_urgent = age_q[AGE_W-1];
  assign scrub_seq_last = last_q;
  assign scrub_seq_index = index_q;
  assign scrub_seq_slot_index = slot_q;

endmodule

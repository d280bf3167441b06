// Cancel priority token bucket

module pl_arb_cancel_bucket
  import pl_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic [ RATE_W-1:0] cfg_cancel_rate,
    input  logic [DEPTH_W-1:0] cfg_cancel_depth,
    input  logic               request_bucket_debit,
    input  logic               grant_bucket_refund,
    output logic               bucket_request_available,
    output logic [DEPTH_W-1:0] bucket_tokens
);

  localparam int unsigned FractionW = 16;
  localparam int unsigned EarnedW = RATE_W + 1 - FractionW;
  localparam int unsigned SumW = DEPTH_W + 2;

  logic [FractionW-1:0] fraction_q;
  logic [  EarnedW-1:0] earned_q;
  logic [  DEPTH_W-1:0] tokens_q;
  logic                 refund_q;

  logic [     RATE_W:0] fraction_sum;
  logic                 bucket_full;
  logic [     SumW-1:0] tokens_kept;
  logic [     SumW-1:0] tokens_debited;
  logic [  DEPTH_W-1:0] tokens_kept_capped;
  logic [  DEPTH_W-1:0] tokens_debited_capped;
  logic [  DEPTH_W-1:0] tokens_next;

  // Accrue the fraction, whole tokens are added one cycle later
  assign fraction_sum = {1'b0, fraction_q} + {1'b0, cfg_cancel_rate};
  assign bucket_full  = tokens_q >= cfg_cancel_depth;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fraction_q <= '0;
      earned_q   <= '0;
    end else if (bucket_full) begin
      fraction_q <= '0;
      earned_q   <= '0;
    end else begin
      fraction_q <= fraction_sum[FractionW-1:0];
      earned_q   <= fraction_sum[RATE_W-:EarnedW];
    end
  end

  // Refund a losing priority offer one cycle after the grant stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refund_q <= 1'b0;
    end else begin
      refund_q <= grant_bucket_refund;
    end
  end

  // Count whole tokens, the debit arrives late and selects a precomputed sum
  assign tokens_kept = SumW'(tokens_q) + SumW'(earned_q) + SumW'(refund_q);
  assign tokens_debited = tokens_kept - 1'b1;
  assign tokens_kept_capped = (tokens_kept > SumW'(cfg_cancel_depth)) ? cfg_cancel_depth :
      tokens_kept[DEPTH_W-1:0];
  assign tokens_debited_capped = (tokens_debited > SumW'(cfg_cancel_depth)) ? cfg_cancel_depth :
      tokens_debited[DEPTH_W-1:0];
  assign tokens_next = request_bucket_debit ? tokens_debited_capped : tokens_kept_capped;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tokens_q <= '0;
    end else begin
      tokens_q <= tokens_next;
    end
  end

  assign bucket_request_available = tokens_q != '0;
  assign bucket_tokens = tokens_q;

endmodule

// Two-entry skid buffer

module pl_skid #(
    parameter int unsigned WIDTH = 8
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_data,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data
);

  logic             main_valid_q;
  logic [WIDTH-1:0] main_data_q;
  logic             skid_valid_q;
  logic [WIDTH-1:0] skid_data_q;
  logic             in_ready_q;

  logic             in_fire;
  logic             main_load;
  logic             main_data_enable;
  logic             skid_data_enable;
  logic             main_valid_next;
  logic             skid_valid_next;

  // Load the output stage whenever it is free or draining
  assign in_fire = in_valid && in_ready_q;
  assign main_load = !main_valid_q || out_ready;
  assign main_data_enable = main_load && (skid_valid_q || in_fire);
  assign skid_data_enable = !main_load && in_fire;

  // Next valid state
  assign main_valid_next = main_load ? (skid_valid_q || in_fire) : main_valid_q;
  assign skid_valid_next = main_load ? 1'b0 : (skid_valid_q || in_fire);

  // Ready is held low through reset so that nothing is taken before the first edge.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      main_valid_q <= 1'b0;
      skid_valid_q <= 1'b0;
      in_ready_q   <= 1'b0;
    end else begin
      main_valid_q <= main_valid_next;
      skid_valid_q <= skid_valid_next;
      in_ready_q   <= !skid_valid_next;
    end
  end

  // Data registers
  always_ff @(posedge clk) begin
    if (main_data_enable) begin
      main_data_q <= skid_valid_q ? skid_data_q : in_data;
    end
  end

  always_ff @(posedge clk) begin
    if (skid_data_enable) begin
      skid_data_q <= in_data;
    end
  end

  assign in_ready  = in_ready_q;
  assign out_valid = main_valid_q;
  assign out_data  = main_data_q;

endmodule

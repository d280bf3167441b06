// Lane order entries, free list and handle quota

module pl_order_table
  import pl_pkg::*;
  import pl_lane_pkg::*;
#(
    parameter  int unsigned LANE          = 0,
    parameter  int unsigned HANDLE_DEPTH  = NUM_HANDLES / NUM_LANES,
    localparam int unsigned HANDLE_ADDR_W = (HANDLE_DEPTH > 1) ? $clog2(HANDLE_DEPTH) : 1
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  pl_cfg_t                           cfg,
    input  logic                              lane_ord_read_s0,
    input  logic            [   HANDLE_W-1:0] lane_ord_handle_s0,
    output pl_order_entry_t                   ord_lane_entry_s1,
    output pl_mem_status_t                    ord_lane_status_s1,
    input  logic                              lane_ord_write_s7,
    input  logic            [   HANDLE_W-1:0] lane_ord_handle_s7,
    input  pl_order_entry_t                   lane_ord_entry_s7,
    input  pl_inject_t                        lane_ord_inject,
    input  logic            [   HANDLE_W-1:0] lane_ord_write_handle_s6,
    output pl_mem_status_t                    ord_lane_write_status_s6,
    output pl_mem_status_t                    ord_lane_write_status_s7,
    output logic                              ord_lane_inject_done,
    output logic                              ord_lane_free_valid_s6,
    output pl_free_handle_t                   ord_lane_free_handle_s6,
    output pl_mem_status_t                    ord_lane_free_status_s6,
    output logic            [MEM_INDEX_W-1:0] ord_lane_free_index_s6,
    input  logic                              lane_ord_allocate_s6,
    input  logic                              lane_ord_drop_s6,
    input  logic            [     PORT_W-1:0] lane_ord_allocate_port_s6,
    input  logic                              lane_ord_release_s6,
    input  pl_free_handle_t                   lane_ord_release_handle_s6,
    input  logic            [     PORT_W-1:0] lane_ord_release_port_s6,
    output logic            [  NUM_PORTS-1:0] ord_lane_quota_full_s6,
    output logic            [    QUOTA_W-1:0] ord_lane_fresh_count
);

  localparam int unsigned PREFETCH = 3;
  localparam int unsigned PREFETCH_COUNT_W = 2;
  localparam logic [HANDLE_ADDR_W-1:0] LAST_ADDR = HANDLE_ADDR_W'(HANDLE_DEPTH - 1);
  localparam logic [QUOTA_W-1:0] ALL_HANDLES = QUOTA_W'(HANDLE_DEPTH);

  // Free list element: local index and the generation it carries when next allocated
  typedef struct packed {
    logic [GEN_W-1:0]    generation;
    logic [HANDLE_W-2:0] index;
  } free_index_t;

  // Lane tables are addressed by the handle without its lane bit
  function automatic logic [HANDLE_ADDR_W-1:0] local_index(logic [HANDLE_W-1:0] handle);
    return HANDLE_ADDR_W'(handle >> 1);
  endfunction

  // ---------------------------------------------------------------------------
  // Error injection
  // ---------------------------------------------------------------------------

  logic                       push_q;
  logic                       inject_entry_s7;
  logic                       inject_free_s7;
  logic [1:0]                 inject_enable_s7;
  logic [1:0][CODE_POS_W-1:0] inject_position_s7;

  pl_lane_inject #(
      .LANE(LANE)
  ) u_inject (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .lane_inject               (lane_ord_inject),
      .lane_inject_handle_s6     (lane_ord_write_handle_s6),
      .lane_inject_entry_write_s7(lane_ord_write_s7),
      .lane_inject_free_push_s7  (push_q),
      .inject_entry_s7           (inject_entry_s7),
      .inject_free_s7            (inject_free_s7),
      .inject_enable_s7          (inject_enable_s7),
      .inject_position_s7        (inject_position_s7),
      .inject_entry_status_s6    (ord_lane_write_status_s6),
      .inject_entry_status_s7    (ord_lane_write_status_s7),
      .inject_lane_done          (ord_lane_inject_done)
  );

  // ---------------------------------------------------------------------------
  // Entry RAM
  // ---------------------------------------------------------------------------

  pl_order_entry_ram #(
      .HANDLE_DEPTH(HANDLE_DEPTH)
  ) u_entry_ram (
      .clk                      (clk),
      .lane_entry_read_s0       (lane_ord_read_s0),
      .lane_entry_read_index_s0 (local_index(lane_ord_handle_s0)),
      .entry_lane_data_s1       (ord_lane_entry_s1),
      .entry_lane_status_s1     (ord_lane_status_s1),
      .lane_entry_write_s7      (lane_ord_write_s7),
      .lane_entry_write_index_s7(local_index(lane_ord_handle_s7)),
      .lane_entry_data_s7       (lane_ord_entry_s7),
      .inject_entry_enable_s7   (inject_entry_s7 ? inject_enable_s7 : 2'b00),
      .inject_entry_position_s7 (inject_position_s7)
  );

  // ---------------------------------------------------------------------------
  // Free list: a RAM queue with a small prefetch buffer in front
  // ---------------------------------------------------------------------------

  localparam int unsigned FREE_DATA_W = $bits(free_index_t);
  localparam int unsigned FREE_CHECK_W = pl_secded_pkg::check_width(FREE_DATA_W);
  localparam int unsigned FREE_CODE_W = FREE_DATA_W + FREE_CHECK_W;

  // Prefetched word with its decode and the RAM address it came from
  typedef struct packed {
    free_index_t              word;
    pl_mem_status_t           status;
    logic [HANDLE_ADDR_W-1:0] address;
  } prefetch_t;

  free_index_t                        push_data_q;
  logic        [   HANDLE_ADDR_W-1:0] write_ptr_q;
  logic        [   HANDLE_ADDR_W-1:0] read_ptr_q;
  logic        [   HANDLE_ADDR_W-1:0] fetch_addr_q;
  logic        [         QUOTA_W-1:0] stored_q;
  logic                               inflight_q;
  logic        [    FREE_CHECK_W-1:0] push_check;
  logic        [     FREE_CODE_W-1:0] push_flip;
  logic        [     FREE_CODE_W-1:0] read_code;
  prefetch_t                          landing;
  prefetch_t                          prefetch_q       [PREFETCH];
  logic        [PREFETCH_COUNT_W-1:0] prefetch_count_q;
  logic                               fetch;
  logic                               take_prefetch;
  logic        [         QUOTA_W-1:0] fresh_q;

  // Register each release before it is written
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_q <= 1'b0;
    end else begin
      push_q <= lane_ord_release_s6;
    end
  end

  always_ff @(posedge clk) begin
    if (lane_ord_release_s6) begin
      push_data_q <= '{
          generation: lane_ord_release_handle_s6.generation,
          index: lane_ord_release_handle_s6.handle[HANDLE_W-1:1]
      };
    end
  end

  // Fetch ahead while the buffer and the read in flight leave room
  assign fetch = stored_q != '0 && (32'(prefetch_count_q) + 32'(inflight_q)) < PREFETCH;

  // Encode each push, then flip the injected bits of the lane's next push
  pl_secded_enc #(
      .DATA_W(FREE_DATA_W)
  ) u_free_encoder (
      .data (push_data_q),
      .check(push_check)
  );

  for (genvar i = 0; i < FREE_CODE_W; i++) begin : g_free_flip
    assign push_flip[i] = inject_free_s7 &&
        ((inject_enable_s7[0] && inject_position_s7[0] == CODE_POS_W'(i)) ^
         (inject_enable_s7[1] && inject_position_s7[1] == CODE_POS_W'(i)));
  end

  pl_ram_1r1w #(
      .WIDTH(FREE_CODE_W),
      .DEPTH(HANDLE_DEPTH)
  ) u_free_ram (
      .clk         (clk),
      .read_enable (fetch),
      .read_addr   (read_ptr_q),
      .read_data   (read_code),
      .write_enable(push_q),
      .write_addr  (write_ptr_q),
      .write_data  ({push_check, push_data_q} ^ push_flip)
  );

  // Decode a word as it lands; its status is acted on when a new order takes it
  logic [FREE_CHECK_W-1:0] landing_syndrome;

  pl_secded_dec #(
      .DATA_W(FREE_DATA_W)
  ) u_free_decoder (
      .data         (read_code[FREE_DATA_W-1:0]),
      .check        (read_code[FREE_CODE_W-1:FREE_DATA_W]),
      .data_out     (landing.word),
      .syndrome     (landing_syndrome),
      .corrected    (landing.status.corrected),
      .uncorrectable(landing.status.uncorrectable)
  );

  assign landing.status.syndrome = SYNDROME_W'(landing_syndrome);
  assign landing.address = fetch_addr_q;

  always_ff @(posedge clk) begin
    if (fetch) begin
      fetch_addr_q <= read_ptr_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      stored_q    <= '0;
      inflight_q  <= 1'b0;
    end else begin
      if (push_q) begin
        write_ptr_q <= (write_ptr_q == LAST_ADDR) ? '0 : write_ptr_q + 1'b1;
      end
      if (fetch) begin
        read_ptr_q <= (read_ptr_q == LAST_ADDR) ? '0 : read_ptr_q + 1'b1;
      end
      if (push_q != fetch) begin
        stored_q <= push_q ? stored_q + 1'b1 : stored_q - 1'b1;
      end
      inflight_q <= fetch;
    end
  end

  // Prefetch buffer: allocation takes the head, or a rejected order drops an uncorrectable
  // one, and a landing read joins the tail
  assign take_prefetch = (lane_ord_allocate_s6 || lane_ord_drop_s6) && prefetch_count_q != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefetch_count_q <= '0;
    end else if (take_prefetch != inflight_q) begin
      prefetch_count_q <= inflight_q ? prefetch_count_q + 1'b1 : prefetch_count_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < PREFETCH; i++) begin
      if (take_prefetch) begin
        if (i + 1 < PREFETCH) begin
          prefetch_q[i] <= prefetch_q[i+1];
        end
        if (inflight_q && 32'(prefetch_count_q) == i + 1) begin
          prefetch_q[i] <= landing;
        end
      end else if (inflight_q && 32'(prefetch_count_q) == i) begin
        prefetch_q[i] <= landing;
      end
    end
  end

  // Local indexes never used since reset come from a counter, generation 0
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q <= '0;
    end else if (lane_ord_allocate_s6 && prefetch_count_q == '0) begin
      fresh_q <= fresh_q + 1'b1;
    end
  end

  assign ord_lane_free_valid_s6 = prefetch_count_q != '0 || fresh_q != ALL_HANDLES;
  assign ord_lane_free_handle_s6 = (prefetch_count_q != '0) ?
      '{generation: prefetch_q[0].word.generation, handle: {prefetch_q[0].word.index, 1'(LANE)}} :
      '{generation: '0, handle: {(HANDLE_W - 1)'(fresh_q), 1'(LANE)}};
  assign ord_lane_free_status_s6 = (prefetch_count_q != '0) ? prefetch_q[0].status : '0;

  always_comb begin
    ord_lane_free_index_s6 = '0;
    ord_lane_free_index_s6[HANDLE_ADDR_W-1:0] = prefetch_q[0].address;
  end
  assign ord_lane_fresh_count = fresh_q;

  // ---------------------------------------------------------------------------
  // Handles held per port
  // ---------------------------------------------------------------------------

  localparam int unsigned LOWER_DELAY = 3;

  logic [  NUM_PORTS-1:0][QUOTA_W-1:0] held_q;
  logic [LOWER_DELAY-1:0]              lower_valid_q;
  logic [LOWER_DELAY-1:0][ PORT_W-1:0] lower_port_q;

  // Lower a port's count when its handle is back on the free list, four decisions after the
  // release. Quotas that sum to half the handles then never meet a full lane.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lower_valid_q <= '0;
    end else begin
      lower_valid_q <= {lower_valid_q[LOWER_DELAY-2:0], lane_ord_release_s6};
    end
  end

  always_ff @(posedge clk) begin
    if (lane_ord_release_s6) begin
      lower_port_q[0] <= lane_ord_release_port_s6;
    end
    for (int unsigned i = 1; i < LOWER_DELAY; i++) begin
      if (lower_valid_q[i-1]) begin
        lower_port_q[i] <= lower_port_q[i-1];
      end
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_quota
    logic raise;
    logic lower;

    assign raise = lane_ord_allocate_s6 && lane_ord_allocate_port_s6 == PORT_W'(p);
    assign lower = lower_valid_q[LOWER_DELAY-1] && lower_port_q[LOWER_DELAY-1] == PORT_W'(p);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held_q[p] <= '0;
      end else if (raise != lower) begin
        held_q[p] <= raise ? held_q[p] + 1'b1 : held_q[p] - 1'b1;
      end
    end

    assign ord_lane_quota_full_s6[p] = held_q[p] >= cfg.port_quota[p];
  end

endmodule

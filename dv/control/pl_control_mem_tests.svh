// Memory protection tests

  localparam logic [31:0] VERSION_ECC = 32'h0001_0003;
  localparam logic [31:0] SCRUB_DEFAULT = 32'd256;
  localparam int MEM_WORDS = 6;
  localparam int DECISION_TO_COUNT = 3;

  // Bench model of the record, the counters and the pass counters
  bit mem_held = 0;
  logic [31:0] mem_error_expected = '0;
  logic [31:0] mem_counts[NUM_LANES][MEM_WORDS];
  logic [31:0] mem_passes[NUM_LANES];
  int mem_trip_count = 0;

  function automatic logic [15:0] mem_count_addr(int lane, int word);
    return REG_MEM_COUNT_BASE + 16'(32 * lane + 4 * word);
  endfunction

  function automatic logic [31:0] mem_error_value(int table_id, int lane, int syndrome, int index);
    return {1'b1, 1'b0, 2'(table_id), 3'b0, 1'(lane), 2'b0, 9'(syndrome), 13'(index)};
  endfunction

  function automatic logic [31:0] mem_detail(int table_id, int lane, int index);
    return {13'b0, 2'(table_id), 1'(lane), 3'b0, 13'(index)};
  endfunction

  // An event as a lane presents it: the recorded word is the uncorrectable one of the lowest table
  function automatic pl_mem_event_t mem_event(logic [2:0] corrected, logic [2:0] uncorrectable,
                                              int index, int syndrome);
    pl_mem_event_t event_word;
    event_word.corrected = corrected;
    event_word.uncorrectable = uncorrectable;
    event_word.table_id = uncorrectable[0] ? MEM_SLOT : uncorrectable[1] ? MEM_ENTRY :
        uncorrectable[2] ? MEM_FREE : MEM_SLOT;
    event_word.index = 13'(index);
    event_word.syndrome = 9'(syndrome);
    return event_word;
  endfunction

  function automatic void mem_model_clear_counts();
    mem_held = 0;
    mem_error_expected = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      for (int w = 0; w < MEM_WORDS; w++) mem_counts[lane][w] = '0;
      mem_passes[lane] = '0;
    end
  endfunction

  // Apply one cycle of lane events, presented in the current cycle, to the model. A clear
  // applied in the same cycle goes first. Returns 1 when the cycle trips.
  function automatic bit mem_model_cycle(logic [1:0] valid, pl_mem_event_t event0,
                                         pl_mem_event_t event1, bit clear);
    pl_mem_event_t events[2];
    int take;
    events[0] = event0;
    events[1] = event1;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (!valid[lane]) continue;
      for (int t = 0; t < MEM_TABLES; t++) begin
        if (events[lane].corrected[t] && mem_counts[lane][2*t] != '1) mem_counts[lane][2*t]++;
        if (events[lane].uncorrectable[t] && mem_counts[lane][2*t+1] != '1) begin
          mem_counts[lane][2*t+1]++;
        end
      end
    end
    if (clear) begin
      mem_held = 0;
      mem_error_expected = '0;
    end
    take = -1;
    if (valid[1] && events[1].uncorrectable != '0) take = 1;
    if (valid[0] && events[0].uncorrectable != '0) take = 0;
    if (mem_held || take < 0) return 0;
    mem_held = 1;
    mem_error_expected = mem_error_value(int'(events[take].table_id), take,
                                         int'(events[take].syndrome), int'(events[take].index));
    model_trip(SCOPE_GLOBAL, CAUSE_MEMORY_ERROR,
               mem_detail(int'(events[take].table_id), take, int'(events[take].index)), cycle + 1);
    mem_trip_count++;
    return 1;
  endfunction

  // Present one cycle of events and update the model
  task automatic mem_present(logic [1:0] valid, pl_mem_event_t event0, pl_mem_event_t event1);
    @(negedge clk);
    lane_mem_event_valid = valid;
    lane_mem_event[0] = event0;
    lane_mem_event[1] = event1;
    if (mem_model_cycle(valid, event0, event1, 0)) model_nonce++;
    @(negedge clk);
    lane_mem_event_valid = '0;
  endtask

  // Compare the record, the counters, the pass counters and STATUS[5] with the model
  task automatic mem_check(string where);
    logic [31:0] status;
    read_expect(DESK, REG_MEM_ERROR, mem_error_expected);
    read_word(SAFETY, REG_STATUS, status);
    check(status[5] == mem_held, $sformatf("%s: STATUS[5] %b, expected %b", where, status[5],
                                           mem_held));
    check(mem_kill_held == mem_held, $sformatf("%s: held towards the kill controller %b", where,
                                               mem_kill_held));
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      for (int w = 0; w < MEM_WORDS; w++) begin
        read_expect((lane + w) % 2, mem_count_addr(lane, w), mem_counts[lane][w]);
      end
      read_expect(lane, REG_SCRUB_PASSES + 16'(4 * lane), mem_passes[lane]);
    end
  endtask

  // Present inputs in a chosen cycle, and read a register with its address taken in another
  task automatic timed_read(input int port, input logic [15:0] addr, input longint unsigned at,
                            output logic [31:0] data);
    @(negedge clk);
    while (cycle < at) @(negedge clk);
    check(cycle == at && arready[port], $sformatf("timed read of 0x%04h not taken in cycle %0d",
                                                  addr, at));
    arvalid[port] = 1'b1;
    araddr[port]  = addr;
    @(negedge clk);
    arvalid[port] = 1'b0;
    while (!(rvalid[port] && rready[port])) @(negedge clk);
    data = rdata[port];
  endtask

  task automatic timed_event(input longint unsigned at, input logic [1:0] valid,
                             input pl_mem_event_t event0, input pl_mem_event_t event1,
                             input logic [1:0] pass);
    @(negedge clk);
    while (cycle < at) @(negedge clk);
    check(cycle == at, $sformatf("lane event late for cycle %0d", at));
    lane_mem_event_valid = valid;
    lane_mem_event[0] = event0;
    lane_mem_event[1] = event1;
    lane_mem_scrub_pass = pass;
    @(negedge clk);
    lane_mem_event_valid = '0;
    lane_mem_scrub_pass = '0;
  endtask

  // Write from the desk with no stall, and present a done or events in the cycle the write is
  // applied plus offset (-1 to 1). Returns the cycle the write is applied.
  logic [NUM_LANES-1:0] pulse_done;
  logic [NUM_LANES-1:0] pulse_valid;
  pl_mem_event_t pulse_event[NUM_LANES];

  task automatic desk_write_pulse(input logic [15:0] addr, input logic [31:0] data,
                                  input int offset, output longint unsigned applied);
    longint unsigned pulse_cycle;
    bit responded;
    if (offset < -1 || offset > 1) $fatal(1, "desk_write_pulse: offset %0d", offset);
    @(negedge clk);
    while (!(awready[DESK] && wready[DESK])) @(negedge clk);
    awvalid[DESK] = 1'b1;
    awaddr[DESK] = addr;
    wvalid[DESK] = 1'b1;
    wdata[DESK] = data;
    wstrb[DESK] = 4'hF;
    applied = cycle + 1;
    pulse_cycle = longint'(applied) + longint'(offset);
    responded = 0;
    for (int c = 0; c < 3; c++) begin
      if (cycle == pulse_cycle) begin
        lane_reg_inject_done = pulse_done;
        lane_mem_event_valid = pulse_valid;
        lane_mem_event[0] = pulse_event[0];
        lane_mem_event[1] = pulse_event[1];
      end
      @(negedge clk);
      awvalid[DESK] = 1'b0;
      wvalid[DESK] = 1'b0;
      lane_reg_inject_done = '0;
      lane_mem_event_valid = '0;
      if (!responded && bvalid[DESK] && bready[DESK]) begin
        responded = 1;
        last_resp[DESK] = bresp[DESK];
      end
    end
    while (!responded) begin
      if (bvalid[DESK] && bready[DESK]) begin
        responded = 1;
        last_resp[DESK] = bresp[DESK];
      end
      @(negedge clk);
    end
    check(last_resp[DESK] == OKAY, $sformatf("timed write of 0x%04h refused", addr));
  endtask

  // Open the global scope, so that a memory trip can be seen to close it
  task automatic mem_open_global();
    if (model_state[SCOPE_GLOBAL] == 1) full_reset(SCOPE_GLOBAL, 1);
    if (model_state[SCOPE_GLOBAL] == 2) begin
      write_ok(DESK, REG_ARM, 32'(SCOPE_GLOBAL));
      model_state[SCOPE_GLOBAL] = 0;
      model_record(KIND_ARM, SCOPE_GLOBAL, 0, 0);
      wait_cycles(3);
    end
    check_states("global opened");
  endtask

  // Desk clear of the record
  task automatic mem_clear();
    write_ok(DESK, REG_MEM_ERROR_CLEAR, $urandom());
    mem_held = 0;
    mem_error_expected = '0;
  endtask

  task automatic mem_reset_values(string where);
    logic [31:0] status;
    $display("[%0d] test: memory protection reset values, %s", cycle, where);
    read_expect(DESK, REG_VERSION, VERSION_ECC);
    read_expect(SAFETY, REG_SCRUB_INTERVAL, SCRUB_DEFAULT);
    check(cfg.scrub_interval == SCRUB_DEFAULT, $sformatf("%s: cfg.scrub_interval %0d", where,
                                                         cfg.scrub_interval));
    read_expect(DESK, REG_MEM_ERROR, 0);
    read_expect(SAFETY, REG_MEM_ERROR_CLEAR, 0);
    read_expect(DESK, REG_INJECT_INDEX, 0);
    read_expect(SAFETY, REG_INJECT_BITS, 0);
    check(reg_lane_inject == '0, $sformatf("%s: injection register not clear", where));
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      for (int w = 0; w < MEM_WORDS; w++) read_expect(w % 2, mem_count_addr(lane, w), 0);
      read_expect(lane, REG_SCRUB_PASSES + 16'(4 * lane), 0);
    end
    read_word(DESK, REG_STATUS, status);
    check(status[5] == 1'b0 && !mem_kill_held, $sformatf("%s: memory error held", where));
  endtask

  // Addresses in the memory block that name no register
  logic [15:0] hole_addrs[9] = '{
      16'h1414, 16'h1418, 16'h143C, 16'h1458, 16'h145C, 16'h1478, 16'h147C, 16'h1488, 16'h14FC
  };

  task automatic test_mem_access();
    logic [31:0] value;
    $display("[%0d] test: memory protection register access types", cycle);
    // SCRUB_INTERVAL: RW from the desk, into the configuration
    value = $urandom() | 32'h8000_0000;
    write_ok(DESK, REG_SCRUB_INTERVAL, value);
    read_expect(SAFETY, REG_SCRUB_INTERVAL, value);
    check(cfg.scrub_interval == value, "cfg.scrub_interval not written");
    write_expect(SAFETY, REG_SCRUB_INTERVAL, 32'd5, SLVERR);
    read_expect(SAFETY, REG_ERROR_ADDR, 32'(REG_SCRUB_INTERVAL));
    read_expect(DESK, REG_SCRUB_INTERVAL, value);
    write_ok(DESK, REG_SCRUB_INTERVAL, 32'd0);
    check(cfg.scrub_interval == '0, "scrub interval 0 not taken");
    write_ok(DESK, REG_SCRUB_INTERVAL, SCRUB_DEFAULT);

    // MEM_ERROR and SCRUB_PASSES: read only from both ports
    write_expect(DESK, REG_MEM_ERROR, 32'hFFFF_FFFF, SLVERR);
    read_expect(DESK, REG_ERROR_ADDR, 32'(REG_MEM_ERROR));
    write_expect(SAFETY, REG_MEM_ERROR, 32'h1, SLVERR);
    write_expect(DESK, REG_SCRUB_PASSES, 32'h1, SLVERR);
    write_expect(SAFETY, REG_SCRUB_PASSES + 16'h4, 32'h1, SLVERR);
    read_expect(SAFETY, REG_ERROR_ADDR, 32'(REG_SCRUB_PASSES + 16'h4));
    read_expect(DESK, REG_SCRUB_PASSES + 16'h4, 0);

    // MEM_ERROR_CLEAR: desk write only, reads 0
    write_expect(SAFETY, REG_MEM_ERROR_CLEAR, 32'h1, SLVERR);
    write_ok(DESK, REG_MEM_ERROR_CLEAR, 32'h0);
    read_expect(DESK, REG_MEM_ERROR_CLEAR, 0);
    read_expect(SAFETY, REG_MEM_ERROR_CLEAR, 0);

    // INJECT_INDEX and INJECT_BITS: RW from the desk, unnamed bits read 0
    write_ok(DESK, REG_INJECT_INDEX, 32'hFFFF_FFFF);
    read_expect(SAFETY, REG_INJECT_INDEX, 32'h3001_1FFF);
    check(reg_lane_inject.table_id == pl_mem_table_e'(2'd3) && reg_lane_inject.lane &&
          reg_lane_inject.index == 13'h1FFF, "INJECT_INDEX fields not presented to the lanes");
    write_expect(SAFETY, REG_INJECT_INDEX, 32'h0, SLVERR);
    read_expect(DESK, REG_INJECT_INDEX, 32'h3001_1FFF);
    write_ok(DESK, REG_INJECT_INDEX, 32'h1000_0ABC);
    read_expect(DESK, REG_INJECT_INDEX, 32'h1000_0ABC);
    write_ok(DESK, REG_INJECT_BITS, 32'h7FFF_FFFF);
    read_expect(SAFETY, REG_INJECT_BITS, 32'h0003_FFFF);
    check(!reg_lane_inject.armed && reg_lane_inject.enable == 2'b11 &&
          reg_lane_inject.position == 16'hFFFF, "INJECT_BITS fields not presented to the lanes");
    write_expect(SAFETY, REG_INJECT_BITS, 32'h8000_0000, SLVERR);
    check(!reg_lane_inject.armed, "safety write armed the injection");
    write_ok(DESK, REG_INJECT_BITS, 32'h8001_1234);
    read_expect(DESK, REG_INJECT_BITS, 32'h8001_1234);
    check(reg_lane_inject.armed && reg_lane_inject.enable == 2'b01 &&
          reg_lane_inject.position[1] == 8'h12 && reg_lane_inject.position[0] == 8'h34,
          "armed injection not presented");
    write_ok(DESK, REG_INJECT_BITS, 32'h0);
    write_ok(DESK, REG_INJECT_INDEX, 32'h0);
    check(reg_lane_inject == '0, "injection register not cleared by writes");

    // MEM_COUNT: RW from the desk, every word of both lanes
    begin
      logic [31:0] words[NUM_LANES][MEM_WORDS];
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        for (int w = 0; w < MEM_WORDS; w++) begin
          words[lane][w] = $urandom();
          write_ok(DESK, mem_count_addr(lane, w), words[lane][w]);
        end
      end
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        for (int w = 0; w < MEM_WORDS; w++) begin
          read_expect((lane + w + 1) % 2, mem_count_addr(lane, w), words[lane][w]);
        end
      end
      write_expect(SAFETY, mem_count_addr(1, 3), 32'h0, SLVERR);
      read_expect(DESK, mem_count_addr(1, 3), words[1][3]);
      axi_write(DESK, mem_count_addr(0, 2), 32'h0, 4'h7);
      check(last_resp[DESK] == SLVERR, "partial strobe on MEM_COUNT accepted");
      read_expect(DESK, mem_count_addr(0, 2), words[0][2]);
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        for (int w = 0; w < MEM_WORDS; w++) write_ok(DESK, mem_count_addr(lane, w), 32'h0);
      end
    end

    // Holes in the block
    foreach (hole_addrs[i]) begin
      read_expect(i % 2, hole_addrs[i], 0, SLVERR);
      write_expect(DESK, hole_addrs[i], 32'h1, SLVERR);
    end
    read_expect(DESK, REG_ERROR_ADDR, 32'(hole_addrs[$size(hole_addrs)-1]));
    mem_check("register access");
  endtask

  // A counter and a pass counter show a word DECISION_TO_COUNT cycles after the decision
  task automatic test_mem_count_timing();
    int first_seen[2];
    $display("[%0d] test: memory counter timing", cycle);
    for (int kind = 0; kind < 2; kind++) begin
      logic [15:0] addr;
      logic [31:0] base;
      first_seen[kind] = -1;
      addr = kind == 0 ? mem_count_addr(1, 4) : REG_SCRUB_PASSES + 16'h4;
      read_word(DESK, addr, base);
      // The decision is the cycle before the lane presents the event; the read of address
      // cycle k returns the value held in cycle k + 1
      for (int d = 1; d <= 4; d++) begin
        longint unsigned present;
        logic [31:0] seen;
        present = cycle + 4;
        fork
          timed_event(present, kind == 0 ? 2'b10 : 2'b00, '0, mem_event(3'b100, 3'b000, 9, 0),
                      kind == 0 ? 2'b00 : 2'b10);
          timed_read(d % 2, addr, present - 1 + longint'(d) - 1, seen);
        join
        check(seen == base || seen == base + 1, $sformatf(
              "counter 0x%04h read %0d around one event from %0d", addr, seen, base));
        if (seen == base + 1 && first_seen[kind] < 0) first_seen[kind] = d;
        check((seen == base + 1) == (d >= DECISION_TO_COUNT), $sformatf(
              "counter 0x%04h %0d cycles after the decision reads %0d, base %0d", addr, d,
              seen, base));
        base = base + 1;
        wait_cycles(4);
      end
      if (kind == 0) mem_counts[1][4] = base;
      else mem_passes[1] = base;
    end
    $display("[%0d] test: a corrected word shows in MEM_COUNT %0d cycles after its decision",
             cycle, first_seen[0]);
    $display("[%0d] test: a scrub pass shows in SCRUB_PASSES %0d cycles after its last decision",
             cycle, first_seen[1]);
    mem_check("counter timing");
  endtask

  // Saturation, desk writes and a write meeting a count in one cycle
  task automatic test_mem_saturation();
    longint unsigned applied;
    $display("[%0d] test: memory counter saturation and desk writes", cycle);
    write_ok(DESK, mem_count_addr(0, 2), 32'hFFFF_FFFE);
    mem_counts[0][2] = 32'hFFFF_FFFE;
    for (int i = 0; i < 3; i++) mem_present(2'b01, mem_event(3'b010, 3'b000, i, 0), '0);
    check(mem_counts[0][2] == 32'hFFFF_FFFF, "model did not saturate");
    read_expect(DESK, mem_count_addr(0, 2), 32'hFFFF_FFFF);
    read_expect(SAFETY, mem_count_addr(0, 0), 0);

    // A desk write sets the count, and counting goes on from it
    write_ok(DESK, mem_count_addr(0, 2), 32'd41);
    mem_counts[0][2] = 32'd41;
    mem_present(2'b11, mem_event(3'b011, 3'b000, 1, 0), mem_event(3'b100, 3'b000, 2, 0));
    mem_check("write then count");

    // A count in the cycle a write takes effect is overwritten; one a cycle later adds to it
    pulse_done = '0;
    pulse_valid = 2'b01;
    pulse_event[0] = mem_event(3'b010, 3'b000, 5, 0);
    pulse_event[1] = '0;
    desk_write_pulse(mem_count_addr(0, 2), 32'd1000, -1, applied);
    mem_counts[0][2] = 32'd1000;
    read_expect(DESK, mem_count_addr(0, 2), 32'd1000);
    desk_write_pulse(mem_count_addr(0, 2), 32'd2000, 0, applied);
    mem_counts[0][2] = 32'd2001;
    read_expect(SAFETY, mem_count_addr(0, 2), 32'd2001);
    desk_write_pulse(mem_count_addr(0, 2), 32'd3000, -1, applied);
    mem_counts[0][2] = 32'd3000;
    mem_check("write and count in one cycle");
  endtask

  // The first uncorrectable word trips global and is held; later ones only count
  task automatic test_mem_trip();
    longint unsigned present;
    longint unsigned seen;
    logic [31:0] ring_before;
    int first;
    $display("[%0d] test: first memory error record and trip", cycle);
    mem_open_global();
    first = model_records.size();
    present = cycle + 3;
    fork
      begin
        timed_event(present, 2'b10, '0, mem_event(3'b001, 3'b010, 13'h1ABC, 9'h155), 2'b00);
      end
      watch_scope(SCOPE_GLOBAL, 20, seen);
    join
    check(mem_model_cycle(2'b10, '0, mem_event(3'b001, 3'b010, 13'h1ABC, 9'h155), 0) == 1,
          "model did not trip");
    model_records[first].tod = present + 1;
    model_nonce++;
    check(seen == present + 2, $sformatf(
          "memory error presented in cycle %0d closed global in %0d, expected %0d",
          present, seen, present + 2));
    check(mem_error_expected == 32'h912A_BABC, $sformatf("expected record 0x%08h",
                                                         mem_error_expected));
    mem_check("first error");
    check_states("first error");
    check_ring("first error");
    check_record(SAFETY, first);

    // Later words count but leave the record, the ring and the nonce alone
    read_word(DESK, REG_RING_BASE, ring_before);
    mem_present(2'b01, mem_event(3'b000, 3'b101, 7, 3), '0);
    mem_present(2'b11, mem_event(3'b000, 3'b100, 8, 4), mem_event(3'b000, 3'b001, 9, 5));
    wait_cycles(4);
    read_expect(DESK, REG_RING_BASE, ring_before);
    mem_check("errors while held");
    check_states("errors while held");

    // An uncorrectable counter saturates while held
    write_ok(DESK, mem_count_addr(1, 1), 32'hFFFF_FFFF);
    mem_counts[1][1] = 32'hFFFF_FFFF;
    mem_present(2'b10, '0, mem_event(3'b000, 3'b001, 10, 6));
    mem_check("uncorrectable counter saturated");

    // The two-key reset of global is refused while the record is held
    send_keys(SCOPE_GLOBAL, model_nonce, 1);
    check_states("global reset while held");
    check(kill_state.global_tripped, "global reset while the memory error is held");

    // Only the desk clears the record; the scope stays tripped until the keys
    write_expect(SAFETY, REG_MEM_ERROR_CLEAR, 32'h1, SLVERR);
    mem_check("safety clear refused");
    mem_clear();
    mem_check("cleared");
    check_states("cleared");
    full_reset(SCOPE_GLOBAL, 1);
    check_states("global reset after the clear");
    check_ring("global reset after the clear");

    // The reset record carries the cycle after the second key is applied
    model_records[model_records.size()-1].tod = last_accept[SAFETY] + 2;
    check_record(DESK, model_records.size() - 1);
  endtask

  // Lane 0 first, several tables in one event, re-trip after a clear, clear with a new word
  task automatic test_mem_lanes();
    longint unsigned applied;
    int first;
    $display("[%0d] test: memory errors from both lanes, clear and re-trip", cycle);
    mem_open_global();
    first = model_records.size();
    mem_present(2'b11, mem_event(3'b010, 3'b110, 13'h0123, 9'h1A0),
                mem_event(3'b000, 3'b001, 13'h1F00, 9'h00F));
    check(mem_error_expected == mem_error_value(1, 0, 9'h1A0, 13'h0123), "model picked lane 1");
    wait_cycles(4);
    mem_check("both lanes");
    check_states("both lanes");
    check_ring("both lanes");
    check_record(SAFETY, first);

    // After a clear the next word trips again, with its own record
    mem_clear();
    mem_check("cleared after both lanes");
    mem_present(2'b10, '0, mem_event(3'b000, 3'b100, 13'h0007, 9'h02A));
    wait_cycles(4);
    mem_check("re-trip");
    check_ring("re-trip");
    check_record(DESK, model_records.size() - 1);

    // A clear applied in the cycle of a new word clears the old record, then takes the new one
    pulse_done = '0;
    pulse_valid = 2'b10;
    pulse_event[0] = '0;
    pulse_event[1] = mem_event(3'b000, 3'b011, 13'h0042, 9'h111);
    desk_write_pulse(REG_MEM_ERROR_CLEAR, 32'h0, 0, applied);
    check(mem_model_cycle(2'b10, '0, pulse_event[1], 1) == 1, "model did not trip on a clear");
    model_records[model_records.size()-1].tod = applied + 1;
    model_nonce++;
    wait_cycles(4);
    mem_check("clear with a new word");
    check_ring("clear with a new word");
    check_record(SAFETY, model_records.size() - 1);

    // A clear in the cycle before the word is ordinary: the word trips after it
    pulse_event[1] = mem_event(3'b000, 3'b100, 13'h0043, 9'h022);
    desk_write_pulse(REG_MEM_ERROR_CLEAR, 32'h0, 1, applied);
    mem_held = 0;
    check(mem_model_cycle(2'b10, '0, pulse_event[1], 0) == 1, "model did not trip after a clear");
    model_records[model_records.size()-1].tod = applied + 2;
    model_nonce++;
    wait_cycles(4);
    mem_check("word after a clear");
    check_record(DESK, model_records.size() - 1);
    mem_clear();
    full_reset(SCOPE_GLOBAL, 2);
    check_states("lanes end");
  endtask

  // Records of one cycle: desk trip, echo 3, memory error, lane 0, lane 1
  task automatic test_mem_ring_order();
    int first;
    $display("[%0d] test: memory error record among the trips of one cycle", cycle);
    mem_open_global();
    first = model_records.size();
    fork
      axi_write(DESK, REG_TRIP, 32'd12);
      begin
        while (!reg_kill_trip_valid[DESK]) @(negedge clk);
        echo_kill_trip_valid[3] = 1'b1;
        echo_kill_trip[3] = '{cause: CAUSE_ECHO_MISSING, scope: SCOPE_W'(SCOPE_SESSION_BASE + 3),
                              detail: 32'hC0DE_0003};
        echo_kill_clear[3] = 1'b0;
        lane_kill_trip_valid = '1;
        lane_kill_trip[0] = '{cause: CAUSE_DC_OVERFILL, scope: SCOPE_W'(SCOPE_ACCOUNT_BASE + 4),
                              detail: 32'h0001_0004};
        lane_kill_trip[1] = '{cause: CAUSE_DC_ACK_DEADLINE, scope: SCOPE_W'(SCOPE_GLOBAL),
                              detail: 32'h0010_0005};
        lane_mem_event_valid = 2'b01;
        lane_mem_event[0] = mem_event(3'b000, 3'b100, 13'h0999, 9'h033);
        model_trip(12, CAUSE_MANUAL_DESK, 0, cycle + 1);
        model_trip(SCOPE_SESSION_BASE + 3, CAUSE_ECHO_MISSING, 32'hC0DE_0003, cycle + 1);
        check(mem_model_cycle(2'b01, lane_mem_event[0], '0, 0) == 1, "model did not trip");
        model_trip(SCOPE_ACCOUNT_BASE + 4, CAUSE_DC_OVERFILL, 32'h0001_0004, cycle + 1);
        model_trip(SCOPE_GLOBAL, CAUSE_DC_ACK_DEADLINE, 32'h0010_0005, cycle + 1);
        model_nonce++;
        @(negedge clk);
        echo_kill_trip_valid = '0;
        lane_kill_trip_valid = '0;
        lane_mem_event_valid = '0;
      end
    join
    wait_cycles(10);
    echo_kill_clear[3] = 1'b1;
    check_ring("one cycle of records");
    check_states("one cycle of records");
    for (int n = first; n < model_records.size(); n++) check_record(n % 2, n);
    mem_check("one cycle of records");
    mem_clear();
    full_reset(SCOPE_SESSION_BASE + 3, 1);
    full_reset(SCOPE_GLOBAL, 1);
  endtask

  // Random events on both lanes with desk clears at random, against the model
  task automatic test_mem_random();
    int clear_state = 0;
    int first;
    $display("[%0d] test: random memory events and clears", cycle);
    mem_open_global();
    first = model_records.size();
    for (int c = 0; c < 600; c++) begin
      logic [1:0] valid;
      logic [1:0] pass;
      pl_mem_event_t events[2];
      bit clear_now = 0;
      @(negedge clk);
      awvalid[DESK] = 1'b0;
      wvalid[DESK] = 1'b0;
      // Clear about every 40 cycles, applied in the cycle after the handshake
      if (clear_state == 1) begin
        clear_now = 1;
        clear_state = 2;
      end else if (clear_state == 2 && !bvalid[DESK]) begin
        check(last_resp[DESK] == OKAY, "random clear refused");
        clear_state = 0;
      end else if (clear_state == 2) begin
        last_resp[DESK] = bresp[DESK];
      end else if (clear_state == 0 && $urandom_range(0, 39) == 0 && awready[DESK] &&
                   wready[DESK]) begin
        awvalid[DESK] = 1'b1;
        awaddr[DESK] = REG_MEM_ERROR_CLEAR;
        wvalid[DESK] = 1'b1;
        wdata[DESK] = $urandom();
        wstrb[DESK] = 4'hF;
        clear_state = 1;
      end
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        logic [2:0] corrected;
        logic [2:0] uncorrectable;
        valid[lane] = $urandom_range(0, 2) == 0;
        corrected = 3'($urandom());
        uncorrectable = $urandom_range(0, 5) == 0 ? 3'($urandom()) : 3'b000;
        if (corrected == '0 && uncorrectable == '0) corrected = 3'b001;
        events[lane] = mem_event(corrected, uncorrectable, $urandom(), $urandom());
        pass[lane] = $urandom_range(0, 9) == 0;
        if (pass[lane]) mem_passes[lane]++;
      end
      lane_mem_event_valid = valid;
      lane_mem_event[0] = events[0];
      lane_mem_event[1] = events[1];
      lane_mem_scrub_pass = pass;
      if (mem_model_cycle(valid, events[0], events[1], clear_now)) model_nonce++;
    end
    @(negedge clk);
    awvalid[DESK] = 1'b0;
    wvalid[DESK] = 1'b0;
    lane_mem_event_valid = '0;
    lane_mem_scrub_pass = '0;
    while (bvalid[DESK]) @(negedge clk);
    wait_cycles(20);
    $display("[%0d] test: %0d memory trips so far, %0d records in this run", cycle,
             mem_trip_count, model_records.size() - first);
    check(model_records.size() - first >= 3, "random run tripped fewer than 3 times");
    mem_check("random");
    check_states("random");
    check_ring("random");
    for (int n = first; n < model_records.size(); n++) check_record(n % 2, n);
    if (mem_held) mem_clear();
    full_reset(SCOPE_GLOBAL, 1);
    mem_check("random end");
  endtask

  // Injection: presented from the cycle after the write, disarmed by a done, lost arming
  task automatic test_mem_inject();
    longint unsigned applied;
    longint unsigned changed;
    pl_inject_t previous;
    $display("[%0d] test: injection register", cycle);
    // A write is presented to the lanes from the cycle after it is applied
    previous = reg_lane_inject;
    fork
      axi_write(DESK, REG_INJECT_INDEX, 32'h2001_0155);
      begin
        changed = 0;
        while (changed == 0) begin
          @(negedge clk);
          if (reg_lane_inject != previous) changed = cycle;
        end
      end
    join
    check(changed == last_accept[DESK] + 2, $sformatf(
          "INJECT_INDEX applied in %0d reached the lanes in %0d", last_accept[DESK] + 1, changed));
    check(reg_lane_inject.table_id == MEM_FREE && reg_lane_inject.lane &&
          reg_lane_inject.index == 13'h0155, "INJECT_INDEX fields");
    previous = reg_lane_inject;
    fork
      axi_write(DESK, REG_INJECT_BITS, 32'h8003_E102);
      begin
        changed = 0;
        while (changed == 0) begin
          @(negedge clk);
          if (reg_lane_inject != previous) changed = cycle;
        end
      end
    join
    check(changed == last_accept[DESK] + 2, $sformatf(
          "INJECT_BITS applied in %0d reached the lanes in %0d", last_accept[DESK] + 1, changed));
    check(reg_lane_inject.armed && reg_lane_inject.enable == 2'b11 &&
          reg_lane_inject.position[1] == 8'hE1 && reg_lane_inject.position[0] == 8'h02,
          "armed INJECT_BITS fields");
    read_expect(SAFETY, REG_INJECT_BITS, 32'h8003_E102);

    // A done from the named lane disarms at the end of its cycle; the other fields stay
    wait_cycles(3);
    check(reg_lane_inject.armed, "injection disarmed without a done");
    lane_reg_inject_done = 2'b10;
    @(negedge clk);
    lane_reg_inject_done = '0;
    check(!reg_lane_inject.armed && reg_lane_inject.enable == 2'b11 &&
          reg_lane_inject.index == 13'h0155, "done did not disarm at the end of its cycle");
    read_expect(DESK, REG_INJECT_BITS, 32'h0003_E102);
    read_expect(SAFETY, REG_INJECT_INDEX, 32'h2001_0155);

    // A write with [31] clear disarms
    write_ok(DESK, REG_INJECT_BITS, 32'h8000_0001);
    check(reg_lane_inject.armed, "arming write not taken");
    write_ok(DESK, REG_INJECT_BITS, 32'h0000_0001);
    check(!reg_lane_inject.armed, "disarming write not taken");

    // An arming write applied in the cycle of a done is lost, its other fields kept
    write_ok(DESK, REG_INJECT_INDEX, 32'h0000_0020);
    write_ok(DESK, REG_INJECT_BITS, 32'h8000_0003);
    pulse_done = 2'b01;
    pulse_valid = '0;
    desk_write_pulse(REG_INJECT_BITS, 32'h8001_0405, 0, applied);
    check(!reg_lane_inject.armed, "arming write in a done cycle left the register armed");
    read_expect(DESK, REG_INJECT_BITS, 32'h0001_0405);

    // A done in the cycle before the write leaves the new arming in place
    desk_write_pulse(REG_INJECT_BITS, 32'h8001_0607, -1, applied);
    check(reg_lane_inject.armed, "arming write after a done was lost");
    read_expect(SAFETY, REG_INJECT_BITS, 32'h8001_0607);

    // A done in the cycle after the write disarms it again
    desk_write_pulse(REG_INJECT_BITS, 32'h8002_0809, 1, applied);
    check(!reg_lane_inject.armed, "done after an arming write did not disarm");
    read_expect(DESK, REG_INJECT_BITS, 32'h0002_0809);
    pulse_done = '0;
    write_ok(DESK, REG_INJECT_BITS, 32'h0);
    write_ok(DESK, REG_INJECT_INDEX, 32'h0);
  endtask

  // Repair writes and the memory error bit of TABLE_CMD
  task automatic test_mem_tables();
    logic [31:0] word;
    int seen_before;
    $display("[%0d] test: repair writes and table memory errors", cycle);
    lane_seen.delete();
    lane_bad_index = 77;
    // A read that meets an uncorrectable word ends with both error bits and the raw data
    write_ok(DESK, REG_TABLE_INDEX, 32'd77);
    write_ok(DESK, REG_TABLE_CMD, 32'h102);
    do read_word(DESK, REG_TABLE_CMD, word); while (word[8]);
    check(word == 32'h602, $sformatf("read of a bad word ended 0x%08h", word));
    read_expect(DESK, REG_TABLE_DATA + 16'h4, table_pattern(2, 77) [63:32]);

    // The next go clears both bits, while busy and after
    lane_random_ready = 1'b0;
    lane_delay = 30;
    write_ok(DESK, REG_TABLE_INDEX, 32'd78);
    write_ok(DESK, REG_TABLE_CMD, 32'h102);
    read_expect(DESK, REG_TABLE_CMD, 32'h102);
    do read_word(DESK, REG_TABLE_CMD, word); while (word[8]);
    check(word == 32'h002, $sformatf("read of a good word ended 0x%08h", word));
    lane_random_ready = 1'b1;
    lane_delay = 3;

    // A slot write that meets the bad word is refused with both bits
    write_ok(DESK, REG_TABLE_INDEX, 32'd77);
    write_ok(DESK, REG_TABLE_CMD, 32'h110);
    do read_word(DESK, REG_TABLE_CMD, word); while (word[8]);
    check(word == 32'h610, $sformatf("write of a bad word ended 0x%08h", word));

    // A repair write carries write and repair, reads nothing and ends clean
    for (int w = 0; w < 8; w++) write_ok(DESK, REG_TABLE_DATA + 16'(4 * w), 32'(w + 100));
    seen_before = lane_seen.size();
    write_ok(DESK, REG_TABLE_CMD, 32'h132);
    do read_word(DESK, REG_TABLE_CMD, word); while (word[8]);
    check(word == 32'h032, $sformatf("repair write ended 0x%08h", word));
    check(lane_seen.size() == seen_before + 1 && lane_seen[seen_before].repair &&
          lane_seen[seen_before].write && lane_seen[seen_before].table_id == TABLE_ORDER &&
          lane_seen[seen_before].index == 77 && lane_seen[seen_before].wdata[63:32] == 32'd101,
          "repair request fields");
    read_expect(DESK, REG_TABLE_DATA + 16'h4, 32'd101);

    // Repair is stored with go clear, and sent only with write
    write_ok(DESK, REG_TABLE_CMD, 32'h020);
    read_expect(DESK, REG_TABLE_CMD, 32'h020);
    seen_before = lane_seen.size();
    write_ok(DESK, REG_TABLE_INDEX, 32'd5);
    write_ok(DESK, REG_TABLE_CMD, 32'h120);
    do read_word(DESK, REG_TABLE_CMD, word); while (word[8]);
    check(word == 32'h020, $sformatf("read with repair set ended 0x%08h", word));
    check(lane_seen.size() == seen_before + 1 && !lane_seen[seen_before].repair &&
          !lane_seen[seen_before].write, "repair sent with a read");
    seen_before = lane_seen.size();
    write_ok(DESK, REG_TABLE_CMD, 32'h110);
    do read_word(DESK, REG_TABLE_CMD, word); while (word[8]);
    check(lane_seen.size() == seen_before + 1 && !lane_seen[seen_before].repair &&
          lane_seen[seen_before].write, "repair sent with a plain write");

    // A repair from the safety port ends with the error bit alone and never reaches a lane
    seen_before = lane_seen.size();
    write_ok(SAFETY, REG_TABLE_CMD, 32'h132);
    read_expect(SAFETY, REG_TABLE_CMD, 32'h232);
    check(lane_seen.size() == seen_before, "safety repair reached the lane");
    write_ok(SAFETY, REG_TABLE_CMD, 32'h0);
    write_ok(DESK, REG_TABLE_CMD, 32'h0);
    lane_bad_index = -1;
  endtask

  task automatic test_memory();
    test_mem_access();
    test_mem_count_timing();
    test_mem_saturation();
    test_mem_trip();
    test_mem_lanes();
    test_mem_ring_order();
    test_mem_random();
    test_mem_inject();
    test_mem_tables();
  endtask

  // Leave memory state and events in flight for a reset in mid-traffic
  task automatic mem_load_before_reset();
    write_ok(DESK, REG_SCRUB_INTERVAL, 32'd7);
    write_ok(DESK, REG_INJECT_INDEX, 32'h1001_0003);
    write_ok(DESK, REG_INJECT_BITS, 32'h8003_0102);
    write_ok(DESK, mem_count_addr(1, 5), 32'd99);
    mem_present(2'b01, mem_event(3'b001, 3'b010, 3, 4), '0);
    check(mem_kill_held && reg_lane_inject.armed, "memory state not loaded before the reset");
  endtask

  task automatic mem_events_until_reset();
    forever begin
      @(negedge clk);
      lane_mem_event_valid = 2'($urandom());
      lane_mem_event[0] = mem_event(3'b111, 3'b001, $urandom(), $urandom());
      lane_mem_event[1] = mem_event(3'b111, 3'b100, $urandom(), $urandom());
      lane_mem_scrub_pass = 2'($urandom());
      lane_reg_inject_done = 2'($urandom_range(0, 2));
    end
  endtask

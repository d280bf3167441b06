// Echo comparator unit test
`timescale 1ns / 1ps

module pl_echo_tb;
  import pl_pkg::*;

  // Bitwise reflected CRC-32 over one beat, byte 0 first, in zlib's running form
  function automatic int unsigned crc_beat(int unsigned crc, longint unsigned beat);
    logic [31:0] state;
    state = ~crc;
    for (int k = 0; k < 64; k++) begin
      state = (state[0] ^ beat[k]) ? ((state >> 1) ^ 32'hEDB8_8320) : (state >> 1);
    end
    return ~state;
  endfunction

  localparam int CYCLES = 200000;
  localparam int DRAIN = 3000;
  localparam int DEPTH = 64;
  localparam int CLEAN_CYCLES = 20000;
  localparam int LOOP_START = 8000;
  localparam int LOOP_END = 16000;
  bit loop_mode[4] = '{default: 0};
  int loop_messages = 0;
  int near_full_cycles = 0;

  logic clk = 0;
  logic rst_n = 0;
  logic init_done;
  pl_cfg_t cfg;
  logic [3:0] egress_tvalid, egress_tready, egress_tlast;
  logic [3:0][63:0] egress_tdata;
  logic [3:0] echo_tvalid, echo_tready, echo_tlast;
  logic [3:0][63:0] echo_tdata;
  logic [3:0] echo_egr_hold;
  logic [3:0] echo_kill_trip_valid;
  pl_trip_t [3:0] echo_kill_trip;
  logic [3:0] echo_kill_clear;
  logic [3:0] echo_wdog_message, echo_wdog_inflight, echo_stats_match, echo_stats_fault;

  pl_echo dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .init_done           (init_done),
      .cfg                 (cfg),
      .egress_tvalid       (egress_tvalid),
      .egress_tready       (egress_tready),
      .egress_tdata        (egress_tdata),
      .egress_tlast        (egress_tlast),
      .echo_tvalid         (echo_tvalid),
      .echo_tready         (echo_tready),
      .echo_tdata          (echo_tdata),
      .echo_tlast          (echo_tlast),
      .echo_egr_hold       (echo_egr_hold),
      .echo_kill_trip_valid(echo_kill_trip_valid),
      .echo_kill_trip      (echo_kill_trip),
      .echo_kill_clear     (echo_kill_clear),
      .echo_wdog_message   (echo_wdog_message),
      .echo_wdog_inflight  (echo_wdog_inflight),
      .echo_stats_match    (echo_stats_match),
      .echo_stats_fault    (echo_stats_fault)
  );

  always #1 clk = ~clk;

  typedef struct {
    longint unsigned beats[$];
    int ready_cycle;
  } echo_msg_t;

  typedef struct {
    int unsigned crc;
    int pushed;
  } entry_t;

  // Stimulus state
  longint unsigned egress_beats[4][$];  // message being sent
  int egress_index[4];
  echo_msg_t echo_pending[4][$];
  longint unsigned echo_beats[4][$];  // echo message being sent
  int echo_index[4];
  int unsigned egress_crc[4];
  int unsigned echo_crc[4];

  // Reference model
  entry_t model_q[4][$];
  int head_since[4];
  bit draining_state[4];
  longint wait_count[4];
  bit echo_done_next[4];
  int unsigned echo_value_next[4];
  bit expect_trip_valid[4];
  pl_trip_t expect_trip[4];
  bit expect_hold[4];
  bit expect_match[4];
  bit expect_fault[4];
  bit expect_message[4];

  int errors = 0;
  int cycle;
  bit stopping;
  int trip_counts[4][3];
  int head_matches = 0;
  int unsigned timeout_history[int];
  int flushes = 0;

  task automatic fail(string msg);
    errors++;
    if (errors < 20) $display("ERROR cycle %0d: %s", cycle, msg);
  endtask

  function automatic longint unsigned rand64();
    return {$urandom, $urandom};
  endfunction

  task automatic drive_inputs();
    bit waiting_for_loop;
    init_done = cycle > 20;
    for (int s = 0; s < 4; s++) begin
      // Send the next egress beat, or start a message when not held
      if (egress_taken[s]) begin
        egress_index[s]++;
        if (egress_index[s] == egress_beats[s].size()) begin
          egress_beats[s].delete();
          egress_index[s] = 0;
        end
      end
      waiting_for_loop = cycle >= LOOP_START && cycle < LOOP_END && !loop_mode[s];
      if (egress_beats[s].size() == 0 && !stopping && !hold_seen[s] && !waiting_for_loop
          && $urandom_range(
              0, 3
          ) == 0) begin
        int n = $urandom_range(0, 1) ? 4 : 2;
        for (int k = 0; k < n; k++) egress_beats[s].push_back(rand64());
        egress_index[s] = 0;
      end
      egress_tvalid[s] = egress_beats[s].size() != 0;
      egress_tdata[s]  = egress_tvalid[s] ? egress_beats[s][egress_index[s]] : 64'h0;
      egress_tlast[s]  = egress_tvalid[s] && egress_index[s] == egress_beats[s].size() - 1;
      egress_tready[s] = 1'($urandom_range(0, 3) != 0);

      // Loop the egress beats straight back as the echo in the loopback phase
      if (!loop_mode[s] && cycle >= LOOP_START && cycle < LOOP_END && egress_beats[s].size() == 0
          && echo_beats[s].size() == 0 && echo_pending[s].size() == 0) begin
        loop_mode[s] = 1;
      end
      if (loop_mode[s] && cycle >= LOOP_END && egress_beats[s].size() == 0) loop_mode[s] = 0;
      if (loop_mode[s]) begin
        echo_tvalid[s] = egress_tvalid[s] && egress_tready[s];
        echo_tdata[s]  = egress_tdata[s];
        echo_tlast[s]  = egress_tlast[s];
        continue;
      end

      // Send the next beat of the oldest due echo
      if (echo_taken[s] && !loop_mode[s]) begin
        echo_index[s]++;
        if (echo_index[s] == echo_beats[s].size()) begin
          echo_beats[s].delete();
          echo_index[s] = 0;
        end
      end
      if (echo_beats[s].size() == 0 && echo_pending[s].size() > 0
          && echo_pending[s][0].ready_cycle <= cycle) begin
        echo_beats[s] = echo_pending[s][0].beats;
        void'(echo_pending[s].pop_front());
        echo_index[s] = 0;
      end
      if (!echo_stalled[s]) begin
        echo_tvalid[s] = echo_beats[s].size() != 0 && $urandom_range(0, 4) != 0;
      end
      echo_tdata[s] = echo_beats[s].size() != 0 ? echo_beats[s][echo_index[s]] : 64'h0;
      echo_tlast[s] = echo_beats[s].size() != 0 && echo_index[s] == echo_beats[s].size() - 1;
    end
  endtask

  bit hold_seen[4];
  bit echo_stalled[4];
  bit echo_taken[4];
  bit egress_taken[4];

  // Echo each message after a delay, with occasional faults
  task automatic encoder_echo(int s, longint unsigned beats[$]);
    echo_msg_t m;
    int fault = (stopping || cycle < CLEAN_CYCLES) ? 99 : $urandom_range(0, 99);
    int last_ready = echo_pending[s].size() > 0 ? echo_pending[s][$].ready_cycle : 0;
    if (loop_mode[s]) return;
    m.beats = beats;
    m.ready_cycle = cycle +
        (cfg.echo_timeout == 0 ? $urandom_range(100, 600) : $urandom_range(5, 60));
    if (m.ready_cycle < last_ready) m.ready_cycle = last_ready;
    if (fault == 0) return;  // lost
    if (fault == 1) begin
      int index = $urandom_range(0, beats.size() - 1);
      int bit_index = $urandom_range(0, 63);
      m.beats[index] ^= 64'h1 << bit_index;
    end
    echo_pending[s].push_back(m);
    if (fault == 2) echo_pending[s].push_back(m);  // duplicate
    if (fault == 3) begin  // extra
      echo_msg_t x;
      x.beats.push_back(rand64());
      x.beats.push_back(rand64());
      x.ready_cycle = m.ready_cycle;
      echo_pending[s].push_back(x);
    end
  endtask

  task automatic observe();
    for (int s = 0; s < 4; s++) begin
      bit push;
      bit pop_one;
      bit pop_two;
      bit trip;
      bit flush;
      bit echo_done;
      int unsigned echo_value;
      int stored;
      int old_front;
      entry_t push_entry;
      entry_t view[$];
      pl_cause_e cause;
      int unsigned detail;
      int unsigned timeout = cfg.echo_timeout;

      // Check the outputs against the model
      if (echo_kill_trip_valid[s] !== expect_trip_valid[s])
        fail($sformatf(
             "session %0d trip_valid %b expected %b",
             s,
             echo_kill_trip_valid[s],
             expect_trip_valid[s]
             ));
      else if (expect_trip_valid[s] && echo_kill_trip[s] !== expect_trip[s])
        fail($sformatf("session %0d trip %h expected %h", s, echo_kill_trip[s], expect_trip[s]));
      if (echo_egr_hold[s] !== expect_hold[s])
        fail($sformatf("session %0d hold %b expected %b", s, echo_egr_hold[s], expect_hold[s]));
      if (echo_kill_clear[s] !== !draining_state[s]) fail($sformatf("session %0d clear wrong", s));
      if (echo_stats_match[s] !== expect_match[s])
        fail($sformatf("session %0d match pulse wrong", s));
      if (echo_stats_fault[s] !== expect_fault[s])
        fail($sformatf("session %0d fault pulse wrong", s));
      if (echo_wdog_message[s] !== expect_message[s])
        fail($sformatf("session %0d message pulse wrong", s));
      if (echo_wdog_inflight[s] !== (model_q[s].size() != 0))
        fail($sformatf("session %0d inflight wrong", s));
      if (echo_tready[s] !== init_done) fail("echo_tready differs from init_done");
      hold_seen[s] = echo_egr_hold[s];
      if (echo_kill_trip_valid[s]) trip_counts[s][echo_kill_trip[s].cause-CAUSE_ECHO_MISMATCH]++;

      // Take the egress push and the echo finishing in this cycle
      push = egress_tvalid[s] && egress_tready[s] && egress_tlast[s];
      if (egress_tvalid[s] && egress_tready[s])
        egress_crc[s] = crc_beat(egress_crc[s], egress_tdata[s]);
      if (push) begin
        push_entry = '{crc: egress_crc[s], pushed: cycle};
        encoder_echo(s, egress_beats[s]);
        if (loop_mode[s]) loop_messages++;
        egress_crc[s] = 0;
      end
      echo_done = 0;
      if (echo_tvalid[s] && echo_tready[s]) begin
        echo_crc[s] = crc_beat(echo_crc[s], echo_tdata[s]);
        if (echo_tlast[s]) begin
          echo_done   = 1;
          echo_value  = echo_crc[s];
          echo_crc[s] = 0;
        end
      end
      echo_stalled[s] = echo_tvalid[s] && !echo_tready[s];
      echo_taken[s] = echo_tvalid[s] && echo_tready[s];
      egress_taken[s] = egress_tvalid[s] && egress_tready[s];

      // Let the compare see a CRC pushed in the same cycle
      stored = model_q[s].size();
      old_front = stored > 0 ? model_q[s][0].pushed : -1;
      view = model_q[s];
      if (push) view.push_back(push_entry);

      // Decide this cycle
      pop_one = 0;
      pop_two = 0;
      trip = 0;
      cause = CAUSE_NONE;
      detail = 0;
      if (!draining_state[s]) begin
        if (echo_done) begin
          detail = echo_value;
          if (view.size() > 0 && view[0].crc == echo_value) begin
            pop_one = 1;
          end else if (view.size() > 1 && view[1].crc == echo_value) begin
            pop_two = 1;
            trip = 1;
            cause = CAUSE_ECHO_MISSING;
            detail = view[0].crc;
          end else if (view.size() == 0) begin
            trip  = 1;
            cause = CAUSE_ECHO_EXTRA;
          end else begin
            trip  = 1;
            cause = CAUSE_ECHO_MISMATCH;
          end
        end else if (timeout_history[cycle-3] != 0 && stored > 0 && head_since[s] < cycle
                     && cycle - model_q[s][0].pushed >= timeout_history[cycle-3]) begin
          pop_one = 1;
          trip = 1;
          cause = CAUSE_ECHO_MISSING;
          detail = model_q[s][0].crc;
        end
      end
      expect_trip_valid[s] = trip;
      expect_trip[s].cause = cause;
      expect_trip[s].scope = 6'(48 + s);
      expect_trip[s].detail = detail;
      expect_match[s] = echo_done && pop_one && !trip;
      expect_fault[s] = trip;
      expect_message[s] = echo_done;
      if (expect_match[s]) head_matches++;

      // Predict the hold from the count at the start of this cycle
      expect_hold[s] = stored >= DEPTH - 2;
      if (expect_hold[s]) near_full_cycles++;

      // Drain for one timeout and one more cycle, then flush
      flush = draining_state[s] && wait_count[s] == 0;
      if (draining_state[s] && wait_count[s] != 0) wait_count[s]--;
      if (trip) begin
        draining_state[s] = 1;
        wait_count[s] = longint'(timeout) + 1;
      end else if (flush) begin
        draining_state[s] = 0;
        flushes++;
      end
      expect_hold[s] = expect_hold[s] || draining_state[s];

      // Update the queue
      if (flush) begin
        view.delete();
        if (push) view.push_back(push_entry);
      end else if (pop_two) begin
        void'(view.pop_front());
        void'(view.pop_front());
      end else if (pop_one) begin
        void'(view.pop_front());
      end
      model_q[s] = view;
      if (model_q[s].size() > DEPTH) fail($sformatf("session %0d in-flight overflow in model", s));
      if (model_q[s].size() > 0 && model_q[s][0].pushed != old_front) head_since[s] = cycle + 1;
    end
  endtask

  task automatic run_random();
    cfg = '0;
    cfg.echo_timeout = 300;
    init_done = 0;
    egress_tvalid = '0;
    egress_tready = '0;
    egress_tdata = '0;
    egress_tlast = '0;
    echo_tvalid = '0;
    echo_tdata = '0;
    echo_tlast = '0;
    for (int s = 0; s < 4; s++) begin
      egress_index[s] = 0;
      echo_index[s] = 0;
      egress_crc[s] = 0;
      echo_crc[s] = 0;
      head_since[s] = 0;
      draining_state[s] = 0;
      wait_count[s] = 0;
      echo_done_next[s] = 0;
      expect_trip_valid[s] = 0;
      expect_trip[s] = '0;
      expect_hold[s] = 0;
      hold_seen[s] = 0;
      expect_match[s] = 0;
      expect_fault[s] = 0;
      expect_message[s] = 0;
    end
    repeat (3) @(posedge clk);
    rst_n = 1;
    $display("pl_echo_tb: running %0d cycles with lost, corrupt, duplicate and extra echoes",
             CYCLES);
    for (cycle = 1; cycle <= CYCLES + DRAIN; cycle++) begin
      stopping = cycle > CYCLES;
      @(posedge clk);
      #0.1;
      if (cycle == CYCLES / 2) begin
        cfg.echo_timeout = 0;
        $display("  cycle %0d: ageing off", cycle);
      end
      if (cycle == CYCLES * 3 / 4) begin
        cfg.echo_timeout = 40;
        $display("  cycle %0d: echo timeout 40", cycle);
      end
      timeout_history[cycle] = cfg.echo_timeout;
      drive_inputs();
      @(negedge clk);
      observe();
      if (cycle == CLEAN_CYCLES) begin
        int trips = 0;
        for (int s = 0; s < 4; s++)
        trips += trip_counts[s][0] + trip_counts[s][1] + trip_counts[s][2];
        $display("  cycle %0d: %0d loopback messages", cycle, loop_messages);
        $display("  cycle %0d: clean phase done, %0d trips, %0d head matches", cycle, trips,
                 head_matches);
        if (trips != 0) fail("trip during clean traffic");
      end
      if (cycle % 50000 == 0)
        $display("  cycle %0d: %0d head matches, %0d flushes", cycle, head_matches, flushes);
    end
    for (int s = 0; s < 4; s++) begin
      $display("  session %0d trips: mismatch %0d, missing %0d, extra %0d", s, trip_counts[s][0],
               trip_counts[s][1], trip_counts[s][2]);
      if (trip_counts[s][0] == 0 || trip_counts[s][1] == 0 || trip_counts[s][2] == 0)
        fail($sformatf("session %0d did not see every trip cause", s));
    end
    if (head_matches == 0) fail("no head matches");
    $display("  %0d session-cycles held near full", near_full_cycles);
    if (near_full_cycles == 0) fail("in-flight FIFO never near full");
    if (errors == 0) $display("PASS pl_echo_tb");
    else $fatal(1, "FAIL pl_echo_tb: %0d errors", errors);
  endtask

  // Directed ageing cases around changes of the timeout
  typedef struct {
    int unsigned timeout_before;
    int unsigned timeout_after;
    int change_offset;
    int echo_offset;
  } ageing_case_t;

  typedef struct {
    int cause_cycle;
    pl_trip_t trip;
  } trip_seen_t;

  localparam int AGEING_LEAD = 12;
  localparam int AGEING_SPAN = 800;
  localparam int NO_ECHO = -1;

  ageing_case_t ageing_cases[$];
  int ageing_session;
  int ageing_pushed;
  int ageing_change;
  int unsigned ageing_value;
  int ageing_echo;
  longint unsigned ageing_beats[2];
  trip_seen_t ageing_trips[$];
  int ageing_matches[$];
  int ageing_clear_fell;
  int ageing_clear_rose;
  int ageing_trip_total = 0;
  int ageing_match_total = 0;

  // Queue every case: a write of 350 10 to 30 cycles after the push, with a late echo and
  // with none, then writes of 0 and of other values near the cycle the head ages out
  task automatic queue_ageing_cases();
    for (int delay = 10; delay <= 30; delay++) begin
      ageing_cases.push_back('{0, 350, delay, (delay % 2 == 0) ? 349 : 200 + delay});
      ageing_cases.push_back('{0, 350, delay, NO_ECHO});
    end
    ageing_cases.push_back('{0, 350, 20, 350});
    ageing_cases.push_back('{0, 350, 400, NO_ECHO});
    ageing_cases.push_back('{0, 350, 345, NO_ECHO});
    for (int early = 0; early <= 5; early++) begin
      ageing_cases.push_back('{350, 0, 350 - early, (early < 3) ? NO_ECHO : 700});
    end
    ageing_cases.push_back('{350, 0, 20, 700});
    ageing_cases.push_back('{350, 100, 98, NO_ECHO});
    ageing_cases.push_back('{350, 100, 150, NO_ECHO});
    ageing_cases.push_back('{100, 350, 97, NO_ECHO});
    ageing_cases.push_back('{100, 350, 98, NO_ECHO});
    ageing_cases.push_back('{100, 350, 97, 300});
  endtask

  // Timeout in use for ageing in a cycle, by the rule that a change applies 3 cycles later
  function automatic int unsigned ageing_timeout(int at);
    return timeout_history.exists(at - 3) ? timeout_history[at-3] : 0;
  endfunction

  // Drive one cycle of the case and record what the session reports
  task automatic ageing_cycle();
    @(posedge clk);
    #0.1;
    cycle++;
    if (cycle == ageing_change) cfg.echo_timeout = ageing_value;
    timeout_history[cycle] = cfg.echo_timeout;
    for (int s = 0; s < 4; s++) begin
      bit egress_beat;
      bit echo_beat;
      egress_beat = s == ageing_session && (cycle == ageing_pushed - 1 || cycle == ageing_pushed);
      echo_beat = s == ageing_session && (cycle == ageing_echo - 1 || cycle == ageing_echo);
      egress_tvalid[s] = egress_beat;
      egress_tready[s] = 1'b1;
      egress_tlast[s] = egress_beat && cycle == ageing_pushed;
      egress_tdata[s] = egress_beat ? ageing_beats[cycle-ageing_pushed+1] : 64'h0;
      echo_tvalid[s] = echo_beat;
      echo_tlast[s] = echo_beat && cycle == ageing_echo;
      echo_tdata[s] = echo_beat ? ageing_beats[cycle-ageing_echo+1] : 64'h0;
    end
    @(negedge clk);

    // The trip request and the match pulse are registered, so they show a cycle late
    for (int s = 0; s < 4; s++) begin
      if (s != ageing_session) begin
        if (echo_kill_trip_valid[s] || !echo_kill_clear[s])
          fail($sformatf("session %0d tripped with no traffic", s));
        continue;
      end
      if (echo_kill_trip_valid[s]) begin
        trip_seen_t seen;
        seen.cause_cycle = cycle - 1;
        seen.trip = echo_kill_trip[s];
        ageing_trips.push_back(seen);
      end
      if (echo_stats_match[s]) ageing_matches.push_back(cycle - 1);
      if (!echo_kill_clear[s] && ageing_clear_fell < 0) ageing_clear_fell = cycle;
      if (echo_kill_clear[s] && ageing_clear_fell >= 0 && ageing_clear_rose < 0)
        ageing_clear_rose = cycle;
    end
  endtask

  // Run one case from reset and check it against the specification's rule
  task automatic run_ageing_case(int index, ageing_case_t item);
    int expire;
    int echo_done;
    int unsigned drain_timeout;
    int unsigned crc;
    pl_trip_t expect_trip;
    string echo_text;
    string name;

    // Reset with the starting timeout, so every case begins with an empty FIFO
    rst_n = 1'b0;
    cfg.echo_timeout = item.timeout_before;
    egress_tvalid = '0;
    echo_tvalid = '0;
    repeat (2) @(posedge clk);
    #0.1;
    rst_n = 1'b1;
    timeout_history.delete();
    ageing_trips.delete();
    ageing_matches.delete();
    ageing_clear_fell = -1;
    ageing_clear_rose = -1;
    ageing_session = index % 4;
    ageing_pushed = cycle + AGEING_LEAD;
    ageing_change = ageing_pushed + item.change_offset;
    ageing_value = item.timeout_after;
    ageing_echo = (item.echo_offset == NO_ECHO) ? -10 : ageing_pushed + item.echo_offset;
    ageing_beats[0] = rand64();
    ageing_beats[1] = rand64();
    crc = crc_beat(crc_beat(0, ageing_beats[0]), ageing_beats[1]);
    expect_trip.cause = CAUSE_ECHO_MISSING;
    expect_trip.scope = 6'(48 + ageing_session);
    expect_trip.detail = crc;
    if (item.echo_offset == NO_ECHO) echo_text = "never";
    else echo_text = $sformatf("at push + %0d", item.echo_offset);
    name = $sformatf(
        "case %0d (session %0d, %0d to %0d at push + %0d, echo %0s)",
        index,
        ageing_session,
        item.timeout_before,
        item.timeout_after,
        item.change_offset,
        echo_text
    );
    repeat (AGEING_SPAN + AGEING_LEAD) ageing_cycle();

    // The head ages out in the first cycle its age reaches the timeout in use, unless its
    // echo finishes first or in that cycle
    expire = -1;
    echo_done = -1;
    for (int at = ageing_pushed + 1; at < ageing_pushed + AGEING_SPAN; at++) begin
      int unsigned timeout = ageing_timeout(at);
      if (at == ageing_echo) begin
        echo_done = at;
        break;
      end
      if (timeout != 0 && at - ageing_pushed >= timeout) begin
        expire = at;
        break;
      end
    end

    if (expire >= 0) begin
      drain_timeout = timeout_history[expire];
      if (ageing_trips.size() != 1)
        fail($sformatf("%s: %0d trips, expected one", name, ageing_trips.size()));
      if (ageing_trips.size() != 0) begin
        if (ageing_trips[0].cause_cycle != expire)
          fail($sformatf(
               "%s: trip caused in push + %0d, expected push + %0d",
               name,
               ageing_trips[0].cause_cycle - ageing_pushed,
               expire - ageing_pushed
               ));
        if (ageing_trips[0].trip !== expect_trip)
          fail($sformatf(
               "%s: trip %h, expected ECHO_MISSING with the head's CRC %h",
               name,
               ageing_trips[0].trip,
               crc
               ));
      end

      // The drain uses the timeout held at the trip, and the cause clears after it
      if (ageing_clear_fell != expire + 1 || ageing_clear_rose != expire + drain_timeout + 3)
        fail($sformatf(
             "%s: cause not clear from push + %0d to push + %0d, expected %0d to %0d",
             name,
             ageing_clear_fell - ageing_pushed,
             ageing_clear_rose - ageing_pushed,
             expire + 1 - ageing_pushed,
             expire + drain_timeout + 3 - ageing_pushed
             ));
      ageing_trip_total++;
    end else begin
      if (ageing_trips.size() != 0)
        fail($sformatf(
             "%s: trip %h caused in push + %0d, expected none",
             name,
             ageing_trips[0].trip,
             ageing_trips[0].cause_cycle - ageing_pushed
             ));
      if (echo_done < 0) fail($sformatf("%s: the case leaves its head in the FIFO", name));
      else if (ageing_matches.size() != 1 || ageing_matches[0] != echo_done)
        fail($sformatf(
             "%s: echo at push + %0d did not match the head", name, echo_done - ageing_pushed));
      ageing_match_total++;
    end
    if (echo_wdog_inflight[ageing_session]) fail($sformatf("%s: FIFO not empty at the end", name));
  endtask

  task automatic run_ageing();
    int errors_before;
    queue_ageing_cases();
    cfg = '0;
    init_done = 1'b1;
    egress_tvalid = '0;
    egress_tready = '0;
    egress_tdata = '0;
    egress_tlast = '0;
    echo_tvalid = '0;
    echo_tdata = '0;
    echo_tlast = '0;
    cycle = 0;
    $display("pl_echo_tb: %0d ageing cases around timeout changes", ageing_cases.size());
    foreach (ageing_cases[i]) begin
      errors_before = errors;
      run_ageing_case(i, ageing_cases[i]);
      if (errors != errors_before || i % 10 == 0)
        $display(
            "  case %0d: %0d to %0d at push + %0d, %0s",
            i,
            ageing_cases[i].timeout_before,
            ageing_cases[i].timeout_after,
            ageing_cases[i].change_offset,
            (errors == errors_before) ? "passed" : "FAILED"
        );
    end
    $display("  %0d cases aged out, %0d matched their echo", ageing_trip_total, ageing_match_total);
    if (errors == 0) $display("PASS pl_echo_tb ageing");
    else $fatal(1, "FAIL pl_echo_tb ageing: %0d errors", errors);
  endtask

  // Select the run
  initial begin
    string test_name;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (test_name == "ageing") run_ageing();
    else run_random();
    $finish;
  end

endmodule

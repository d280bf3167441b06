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
        end else if (timeout != 0 && stored > 0 && head_since[s] < cycle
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

  initial begin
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
    $finish;
  end

endmodule

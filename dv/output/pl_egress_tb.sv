// Egress mux unit test
`timescale 1ns / 1ps

module pl_egress_tb;
  import pl_pkg::*;

  localparam int CYCLES = 120000;
  localparam int DRAIN = 2000;

  // Storm test: every STORM_PERIOD cycles, let the FIFOs drain with the lanes idle, then
  // trip accounts 0 to 2 for STORM_KILL cycles and account 3 for the first STORM_KILL_ALL
  // of them, while rejects and unwinds stall for STORM_STALL cycles and the lanes write at
  // full rate. Then run quiet with every stream ready.
  localparam int STORM_CYCLES = 12000;
  localparam int STORM_PERIOD = 600;
  localparam int STORM_KILL = 48;
  localparam int STORM_KILL_ALL = 40;
  localparam int STORM_STALL = 80;

  // Hold test: account 0 is tripped throughout. Sessions 1 to 3 each get one dead write
  // at HOLD_FIRST, so that session 3 is the last whose unwind fills the unwind queue. From
  // HOLD_WRITE, sessions 0 to 2 get 7 dead writes each and session 3 gets 7 dead writes
  // followed by a live message. Responses and unwinds stall until HOLD_RELEASE, which is K.
  localparam int HOLD_CYCLES = 200;
  localparam int HOLD_FIRST = 10;
  localparam int HOLD_WRITE = 20;
  localparam int HOLD_RELEASE = 50;
  localparam int HOLD_DEAD = 7;

  logic clk = 0;
  logic rst_n = 0;
  logic [63:0] tod;
  pl_kill_state_t kill_state;
  logic [NUM_LANES-1:0] lane_egr_valid;
  pl_egress_entry_t [NUM_LANES-1:0] lane_egr_entry;
  logic [3:0] egress_tvalid, egress_tready, egress_tlast;
  logic [3:0][63:0] egress_tdata;
  logic [3:0] echo_egr_hold;
  logic [3:0][1:0] egr_arb_credit_count;
  logic egr_lane_unwind_valid;
  pl_unwind_t egr_lane_unwind;
  logic lane_egr_unwind_ready;
  logic lane_unwind_valid;
  pl_unwind_t lane_unwind;
  logic lane_unwind_take;
  logic [3:0] egr_rsp_valid, egr_rsp_ready;
  pl_rsp_req_t [3:0] egr_rsp;
  logic [3:0] egr_stats_gate_cancel;
  logic [3:0] egr_kill_gate_done;
  logic egr_kill_unwind_idle;

  pl_egress dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .tod                  (tod),
      .kill_state           (kill_state),
      .lane_egr_valid       (lane_egr_valid),
      .lane_egr_entry       (lane_egr_entry),
      .egress_tvalid        (egress_tvalid),
      .egress_tready        (egress_tready),
      .egress_tdata         (egress_tdata),
      .egress_tlast         (egress_tlast),
      .echo_egr_hold        (echo_egr_hold),
      .egr_arb_credit_count (egr_arb_credit_count),
      .egr_lane_unwind_valid(egr_lane_unwind_valid),
      .egr_lane_unwind      (egr_lane_unwind),
      .lane_egr_unwind_ready(lane_egr_unwind_ready),
      .egr_rsp_valid        (egr_rsp_valid),
      .egr_rsp_ready        (egr_rsp_ready),
      .egr_rsp              (egr_rsp),
      .egr_stats_gate_cancel(egr_stats_gate_cancel),
      .egr_kill_gate_done   (egr_kill_gate_done),
      .egr_kill_unwind_idle (egr_kill_unwind_idle),
      .egr_wheel_start_valid (),
      .egr_wheel_start_handle(),
      .egr_wheel_start_cancel(),
      .wheel_egr_hold        ('0)
  );

  // Front the lanes with the unwind skid buffer that the lanes have, so that the unwind
  // queue holds 3 as at top level
  pl_skid #(
      .WIDTH($bits(pl_unwind_t))
  ) u_unwind_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (egr_lane_unwind_valid),
      .in_ready (lane_egr_unwind_ready),
      .in_data  (egr_lane_unwind),
      .out_valid(lane_unwind_valid),
      .out_ready(lane_unwind_take),
      .out_data (lane_unwind)
  );

  always #1 clk = ~clk;

  typedef struct {
    pl_egress_entry_t entry;
    int written;
    bit started;
    bit killed;
    int killed_at;
    int removed_at;
    int beats_sent;
  } model_t;

  model_t entries[int];  // by seq
  int queue[4][$];  // seq per session, in write order
  pl_rsp_req_t response_expect[int];
  pl_unwind_t unwind_expect[int];
  pl_kill_state_t kill_history[int];
  logic [3:0] hold_history[int];
  logic [63:0] tod_history[int];
  int free_credit[4];
  int current_seq[4];
  int errors = 0;
  int sent_count = 0, killed_count = 0, dropped_count = 0, gate_count = 0, gate_stats = 0;
  int paired_writes = 0, paired_drops = 0;
  int gate_done = 0;
  int cycle = 0;
  bit draining = 0;
  int next_seq = 1;
  localparam int LANE_DEPTH = 9;
  logic [NUM_LANES-1:0][LANE_DEPTH-1:0] lane_pipe = '0;
  logic [NUM_LANES-1:0][LANE_DEPTH-1:0][1:0] lane_pipe_session = '0;
  bit dropcopy_slot;

  // Storm test state
  bit storm_test;
  int run_cycles;
  bit storm_kill;
  bit storm_kill_all;
  bit storm_stall;
  bit storm_quiet;
  bit storm_idle;
  int written_order[4][$];  // every write per session, dead or not
  int fifo_mirror[4][$];  // writes not yet removed, as the returned credits show
  int last_held_cause[4];  // latest cycle a session's start could be held by anything but dead entries
  int last_unwind_stall;
  int last_sent_end[4];
  int hold_checks = 0, hold_worst_dead = 0, hold_worst_slack = 1 << 30;

  // Hold test state
  bit hold_test;
  int hold_seq = 0;
  int hold_start = 0;
  int rejects_seen[int], unwinds_seen[int];  // since the message was killed, as seq and handle wrap

  function automatic bit closed(pl_kill_state_t ks, pl_egress_entry_t e);
    bit tripped, cancel_only, order;
    if (e.gate) return 0;
    tripped = ks.port_tripped[e.msg.port] || ks.account_tripped[e.msg.account]
        || ks.session_tripped[e.msg.session] || ks.global_tripped;
    cancel_only = ks.port_cancel_only[e.msg.port] || ks.account_cancel_only[e.msg.account]
        || ks.session_cancel_only[e.msg.session] || ks.global_cancel_only;
    order = e.msg.mtype inside {MSG_NEW, MSG_REPLACE};
    return tripped || (order && cancel_only);
  endfunction

  task automatic fail(string msg);
    errors++;
    if (errors < 20) $display("ERROR cycle %0d: %s", cycle, msg);
  endtask

  function automatic pl_rsp_req_t killed_rsp(pl_egress_entry_t e, logic [63:0] t);
    pl_rsp_req_t r;
    r.port = e.msg.port;
    r.rsp.kind = RSP_REJECT;
    r.rsp.mtype = e.msg.mtype;
    r.rsp.reason = RSN_KILLED;
    r.rsp.seq = e.msg.seq;
    r.rsp.stamp = t[31:0];
    r.rsp.token = (e.msg.mtype == MSG_NEW) ? '0 : e.msg.token;
    return r;
  endfunction

  function automatic pl_unwind_t unwind_of(pl_egress_entry_t e);
    pl_unwind_t u;
    u.mtype = e.msg.mtype;
    u.handle = e.handle;
    u.port = e.msg.port;
    u.session = e.msg.session;
    u.account = e.msg.account;
    u.symbol = e.msg.symbol;
    return u;
  endfunction

  task automatic kill(int seq, logic [63:0] t);
    entries[seq].killed = 1;
    entries[seq].killed_at = cycle;
    rejects_seen.delete(seq);
    unwinds_seen.delete(entries[seq].entry.handle);
    response_expect[seq] = killed_rsp(entries[seq].entry, t);
    unwind_expect[entries[seq].entry.handle] = unwind_of(entries[seq].entry);
    killed_count++;
  endtask

  // Change the kill state at random, mostly on a few scopes
  task automatic step_kill_state();
    int which;
    int index;
    int state;
    if (draining) begin
      kill_state = '0;
      return;
    end
    if (storm_test) begin
      kill_state = '0;
      kill_state.account_tripped[2:0] = {3{storm_kill}};
      kill_state.account_tripped[3] = storm_kill_all;
      return;
    end
    if ($urandom_range(0, 40) != 0) return;
    if ($urandom_range(0, 1) == 0) begin
      kill_state = '0;
      return;
    end
    which = $urandom_range(0, 3);
    index = $urandom_range(0, 3);
    state = $urandom_range(0, 2);
    case (which)
      0: begin
        kill_state.port_tripped[index] = state == 1;
        kill_state.port_cancel_only[index] = state == 2;
      end
      1: begin
        kill_state.account_tripped[index] = state == 1;
        kill_state.account_cancel_only[index] = state == 2;
      end
      2: begin
        kill_state.session_tripped[index] = state == 1;
        kill_state.session_cancel_only[index] = state == 2;
      end
      default: begin
        if ($urandom_range(0, 3) == 0) begin
          kill_state.global_tripped = state == 1;
          kill_state.global_cancel_only = state == 2;
        end
      end
    endcase
  endtask

  // Build a lane write of a new order for one session and account
  function automatic pl_egress_entry_t directed_entry(int session, int account);
    pl_egress_entry_t e;
    e = '0;
    e.msg.mtype = MSG_NEW;
    e.msg.port = 4'(session);
    e.msg.account = 5'(account);
    e.msg.session = 2'(session);
    e.msg.seq = 16'(next_seq);
    e.msg.client_id = $urandom;
    e.msg.symbol = 12'($urandom);
    e.msg.price = $urandom;
    e.msg.quantity = $urandom;
    e.handle = 14'(next_seq);
    e.stamp = $urandom;
    next_seq++;
    free_credit[session]--;
    return e;
  endfunction

  // Drive the hold test by its schedule
  task automatic drive_hold();
    int step;
    bit stalled;
    kill_state = '0;
    kill_state.account_tripped[0] = 1'b1;
    stalled = cycle <= HOLD_RELEASE;
    egress_tready = 4'hF;
    echo_egr_hold = 4'h0;
    egr_rsp_ready = stalled ? 4'h0 : 4'hF;
    lane_unwind_take = !stalled;
    lane_egr_valid = '0;
    lane_egr_entry = '0;

    // Fill the unwind queue from sessions 1, 2 and 3, in that order
    if (cycle == HOLD_FIRST) begin
      lane_egr_valid = 2'b11;
      lane_egr_entry[0] = directed_entry(1, 0);
      lane_egr_entry[1] = directed_entry(2, 0);
    end else if (cycle == HOLD_FIRST + 1) begin
      lane_egr_valid = 2'b01;
      lane_egr_entry[0] = directed_entry(3, 0);
    end

    // Write 7 dead entries in each session, and the live message last in session 3
    step = cycle - HOLD_WRITE;
    if (step >= 0 && step < 2 * (HOLD_DEAD + 1)) begin
      if (step % 2 == 0 && step / 2 < HOLD_DEAD) begin
        lane_egr_valid = 2'b11;
        lane_egr_entry[0] = directed_entry(0, 0);
        lane_egr_entry[1] = directed_entry(1, 0);
      end else if (step % 2 == 1) begin
        lane_egr_valid[1] = 1'b1;
        lane_egr_entry[1] = directed_entry(3, step / 2 < HOLD_DEAD ? 0 : 1);
        if (step / 2 == HOLD_DEAD) hold_seq = int'(lane_egr_entry[1].msg.seq);
        if (step / 2 < HOLD_DEAD) begin
          lane_egr_valid[0] = 1'b1;
          lane_egr_entry[0] = directed_entry(2, 0);
        end
      end
    end
  endtask

  task automatic drive_inputs();
    int s;
    int kind;
    tod = tod + 64'd7;
    if (hold_test) begin
      drive_hold();
      return;
    end
    if (storm_test) begin
      storm_kill  = !draining && cycle % STORM_PERIOD >= 100 && cycle % STORM_PERIOD < 100 + STORM_KILL;
      storm_kill_all = storm_kill && cycle % STORM_PERIOD < 100 + STORM_KILL_ALL;
      storm_stall = !draining && cycle % STORM_PERIOD >= 90 && cycle % STORM_PERIOD < 90 + STORM_STALL;
      storm_idle  = !draining && cycle % STORM_PERIOD >= 60 && cycle % STORM_PERIOD < 90;
      storm_quiet = draining || storm_idle || cycle % STORM_PERIOD >= 90 + STORM_STALL;
    end
    step_kill_state();
    egress_tready = draining || storm_quiet ? 4'hF : 4'($urandom_range(0, 15)) | 4'($urandom_range(0, 15));
    echo_egr_hold = draining || storm_quiet ?
        4'h0 : (($urandom_range(0, 9) == 0) ? 4'($urandom_range(0, 15)) : echo_egr_hold);
    egr_rsp_ready = draining || storm_quiet ? 4'hF : storm_stall ? 4'h0 : 4'($urandom_range(0, 15));
    // Model two lanes, which take unwinds ahead of strategy messages except in drop-copy
    // slots and write a message LANE_DEPTH cycles after selecting it. The two messages
    // selected in one cycle are for different sessions. In a storm the unwinds stall and
    // the lanes select strategy messages past them at full rate.
    dropcopy_slot = !storm_quiet && $urandom_range(0, 3) == 0;
    lane_unwind_take = !dropcopy_slot && !storm_stall;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      lane_pipe[lane] = lane_pipe[lane] << 1;
      lane_pipe_session[lane] = lane_pipe_session[lane] << 2;
    end
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      s = $urandom_range(0, 3);
      if (lane == 1 && lane_pipe[0][0] && s == int'(lane_pipe_session[0][0])) continue;
      if (storm_stall && !draining && free_credit[s] > 0) begin
        lane_pipe[lane][0] = 1'b1;
        lane_pipe_session[lane][0] = 2'(s);
        free_credit[s]--;
      end else if (!draining && !storm_idle && !dropcopy_slot && !lane_unwind_valid && free_credit[s] > 0
          && $urandom_range(0, 2) != 0) begin
        lane_pipe[lane][0] = 1'b1;
        lane_pipe_session[lane][0] = 2'(s);
        free_credit[s]--;
      end
    end
    lane_egr_valid = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (lane_pipe[lane][LANE_DEPTH-1]) begin
        s = lane_pipe_session[lane][LANE_DEPTH-1];
        lane_egr_valid[lane] = 1'b1;
        lane_egr_entry[lane] = '0;
        kind = $urandom_range(0, 9);
        lane_egr_entry[lane].msg.mtype = kind < 4 ? MSG_NEW : kind < 6 ? MSG_REPLACE :
            kind < 9 ? MSG_CANCEL : MSG_GATE_CANCEL;
        // Keep to one gate cancel a cycle, as the single walk does
        if (lane == 1 && lane_egr_valid[0] && lane_egr_entry[0].gate && kind == 9) begin
          lane_egr_entry[lane].msg.mtype = MSG_CANCEL;
          kind = 8;
        end
        lane_egr_entry[lane].gate = kind == 9;
        lane_egr_entry[lane].msg.port = 4'($urandom_range(0, 3));
        lane_egr_entry[lane].msg.account = 5'($urandom_range(0, 3));
        lane_egr_entry[lane].msg.session = 2'(s);
        lane_egr_entry[lane].msg.side = 1'($urandom);
        lane_egr_entry[lane].msg.seq = 16'(next_seq);
        lane_egr_entry[lane].msg.client_id = $urandom;
        lane_egr_entry[lane].msg.slot = 13'($urandom);
        lane_egr_entry[lane].msg.symbol = 12'($urandom);
        lane_egr_entry[lane].msg.price = $urandom;
        lane_egr_entry[lane].msg.quantity = $urandom;
        lane_egr_entry[lane].msg.token = {16'($urandom), $urandom};
        lane_egr_entry[lane].handle = 14'(next_seq);
        lane_egr_entry[lane].stamp = $urandom;
        next_seq++;
      end
    end
  endtask

  // Check the bound on a start held behind n dead entries: first beat by K + 4n + 4, where
  // K is the latest cycle in which one of them died, the live message ahead finished, the
  // message was written, or a response, unwind, beat or echo hold stalled the session, and
  // n counts the dead entries ahead that were still queued after K
  task automatic check_hold(int s, int seq);
    int dead_ahead = 0;
    int latest;
    int index;
    index = -1;
    foreach (written_order[s][i]) begin
      if (written_order[s][i] == seq) index = i;
    end
    if (index < 0) begin
      fail($sformatf("seq %0d started but was never written", seq));
      return;
    end
    latest = entries[seq].written;
    if (last_sent_end[s] > latest) latest = last_sent_end[s];
    if (last_held_cause[s] > latest) latest = last_held_cause[s];
    if (last_unwind_stall > latest) latest = last_unwind_stall;
    for (int i = index - 1; i >= 0; i--) begin
      int ahead = written_order[s][i];
      if (!entries[ahead].killed) break;
      if (entries[ahead].removed_at > latest && entries[ahead].killed_at > latest)
        latest = entries[ahead].killed_at;
    end
    for (int i = index - 1; i >= 0; i--) begin
      int ahead = written_order[s][i];
      if (!entries[ahead].killed) break;
      if (entries[ahead].removed_at < 0)
        fail($sformatf("seq %0d started with dead seq %0d still queued ahead", seq, ahead));
      if (entries[ahead].removed_at > latest) dead_ahead++;
    end
    if (dead_ahead == 0 || latest >= cycle) return;
    hold_checks++;
    if (dead_ahead > hold_worst_dead) hold_worst_dead = dead_ahead;
    if (latest + 4 * dead_ahead + 4 - cycle < hold_worst_slack)
      hold_worst_slack = latest + 4 * dead_ahead + 4 - cycle;
    if (cycle > latest + 4 * dead_ahead + 4)
      fail($sformatf("seq %0d held behind %0d dead entries until cycle %0d, bound %0d",
                     seq, dead_ahead, cycle, latest + 4 * dead_ahead + 4));
  endtask

  // Sample the cycle's handshakes and step the model
  task automatic observe();
    kill_history[cycle] = kill_state;
    hold_history[cycle] = echo_egr_hold;
    tod_history[cycle]  = tod;

    // Note every cycle in which a start could be held by anything but dead entries
    for (int s = 0; s < 4; s++) begin
      if ((egr_rsp_valid[s] && !egr_rsp_ready[s]) || !egress_tready[s] || echo_egr_hold[s])
        last_held_cause[s] = cycle;
    end
    if (lane_unwind_valid && !lane_unwind_take) last_unwind_stall = cycle;

    // Collect returned credits, each for the entry removed from the FIFO head in the cycle before
    for (int s = 0; s < 4; s++) begin
      free_credit[s] += egr_arb_credit_count[s];
      for (int k = 0; k < int'(egr_arb_credit_count[s]); k++) begin
        if (fifo_mirror[s].size() > 0) entries[fifo_mirror[s].pop_front()].removed_at = cycle - 1;
      end
      if (free_credit[s] > 8) fail($sformatf("session %0d credit above 8", s));
      if (egr_stats_gate_cancel[s]) gate_stats++;
      if (egr_kill_gate_done[s]) gate_done++;
    end

    // Check the egress beats
    for (int s = 0; s < 4; s++) begin
      if (egress_tvalid[s]) begin
        int seq;
        int beat;
        if (current_seq[s] == 0) begin
          // Match a new first beat with the oldest live entry
          while (queue[s].size() > 0 && entries[queue[s][0]].killed) void'(queue[s].pop_front());
          if (queue[s].size() == 0) begin
            fail($sformatf("session %0d sent with nothing queued", s));
            continue;
          end
          seq = queue[s][0];
          current_seq[s] = seq;
          entries[seq].started = 1;
          if (storm_test || hold_test) check_hold(s, seq);
          if (hold_test && seq == hold_seq) hold_start = cycle;
          if (closed(kill_history[cycle-1], entries[seq].entry))
            fail($sformatf("seq %0d started with scope closed", seq));
          if (hold_history[cycle-1][s]) fail($sformatf("seq %0d started while held", seq));
          for (int k = entries[seq].written; k < cycle; k++) begin
            if (closed(kill_history[k], entries[seq].entry)) begin
              fail($sformatf("seq %0d sent although its scope closed at cycle %0d", seq, k));
              break;
            end
          end
          if (!entries[seq].entry.gate) begin
            pl_rsp_req_t r;
            r.port = entries[seq].entry.msg.port;
            r.rsp.kind = RSP_ACK;
            r.rsp.mtype = entries[seq].entry.msg.mtype;
            r.rsp.reason = RSN_NONE;
            r.rsp.seq = entries[seq].entry.msg.seq;
            r.rsp.stamp = entries[seq].entry.stamp;
            r.rsp.token = entries[seq].entry.msg.token;
            response_expect[seq] = r;
          end else begin
            gate_count++;
          end
        end
        seq  = current_seq[s];
        beat = entries[seq].beats_sent;
        if (egress_tdata[s] !== pl_msg_beat(entries[seq].entry.msg, 2'(beat)))
          fail($sformatf("seq %0d beat %0d data mismatch", seq, beat));
        if (egress_tlast[s] !== (beat == pl_msg_beats(entries[seq].entry.msg.mtype) - 1))
          fail($sformatf("seq %0d beat %0d tlast wrong", seq, beat));
        if (egress_tready[s]) begin
          entries[seq].beats_sent++;
          if (egress_tlast[s]) begin
            void'(queue[s].pop_front());
            last_sent_end[s] = cycle;
            current_seq[s] = 0;
            sent_count++;
          end
        end
      end
    end

    // Mark queued unstarted entries of a closed scope
    for (int s = 0; s < 4; s++) begin
      foreach (queue[s][i]) begin
        int seq = queue[s][i];
        if (!entries[seq].started && !entries[seq].killed && entries[seq].written < cycle && closed(
                kill_state, entries[seq].entry
            )) begin
          kill(seq, tod);
        end
      end
    end

    // Apply the lane writes, lane 0 first
    if (&lane_egr_valid) begin
      paired_writes++;
      if (closed(kill_state, lane_egr_entry[0]) && closed(kill_state, lane_egr_entry[1]))
        paired_drops++;
    end
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (lane_egr_valid[lane]) begin
        int seq = lane_egr_entry[lane].msg.seq;
        entries[seq] = '{
            entry: lane_egr_entry[lane],
            written: cycle,
            started: 0,
            killed: 0,
            killed_at: 0,
            removed_at: -1,
            beats_sent: 0
        };
        written_order[lane_egr_entry[lane].msg.session].push_back(seq);
        fifo_mirror[lane_egr_entry[lane].msg.session].push_back(seq);
        if (closed(kill_state, lane_egr_entry[lane])) begin
          kill(seq, tod);
          dropped_count++;
        end else begin
          queue[lane_egr_entry[lane].msg.session].push_back(seq);
        end
      end
    end

    // Check the responses
    for (int s = 0; s < 4; s++) begin
      if (egr_rsp_valid[s] && egr_rsp_ready[s]) begin
        int seq = egr_rsp[s].rsp.seq;
        if (egr_rsp[s].rsp.kind == RSP_REJECT) begin
          rejects_seen[seq] = rejects_seen.exists(seq) ? rejects_seen[seq] + 1 : 1;
          if (rejects_seen[seq] > 1) fail($sformatf("seq %0d got a second KILLED reject", seq));
        end
        if (!response_expect.exists(seq)) fail($sformatf("unexpected response seq %0d", seq));
        else begin
          if (response_expect[seq] !== egr_rsp[s])
            fail($sformatf(
                 "response seq %0d differs: got %h expected %h",
                 seq,
                 egr_rsp[s],
                 response_expect[seq]
                 ));
          if (entries[seq].entry.msg.session != 2'(s)) fail("response on the wrong session stream");
          response_expect.delete(seq);
        end
      end
    end

    // Check the unwinds the lanes take
    if (lane_unwind_valid && lane_unwind_take) begin
      int handle = lane_unwind.handle;
      unwinds_seen[handle] = unwinds_seen.exists(handle) ? unwinds_seen[handle] + 1 : 1;
      if (unwinds_seen[handle] > 1) fail($sformatf("handle %0d unwound twice", handle));
      if (!unwind_expect.exists(handle)) fail($sformatf("unexpected unwind handle %0d", handle));
      else begin
        if (unwind_expect[handle] !== lane_unwind)
          fail($sformatf("unwind %0d differs", handle));
        unwind_expect.delete(handle);
      end
    end
  endtask

  initial begin
    tod = 64'h1234_0000;
    kill_state = '0;
    lane_egr_valid = '0;
    lane_egr_entry = '0;
    egress_tready = 0;
    echo_egr_hold = 0;
    egr_rsp_ready = 0;
    lane_unwind_take = 0;
    for (int s = 0; s < 4; s++) begin
      free_credit[s] = 8;
      current_seq[s] = 0;
    end
    storm_test = $test$plusargs("test=storm");
    hold_test = $test$plusargs("test=hold");
    run_cycles = storm_test ? STORM_CYCLES : hold_test ? HOLD_CYCLES : CYCLES;
    for (int s = 0; s < 4; s++) begin
      last_held_cause[s] = 0;
      last_sent_end[s] = 0;
    end
    last_unwind_stall = 0;
    repeat (3) @(posedge clk);
    rst_n = 1;
    if (storm_test)
      $display("pl_egress_tb: running %0d cycles of kill storms with rejects and unwinds stalled",
               run_cycles);
    else if (hold_test)
      $display("pl_egress_tb: running a start held behind 7 dead entries in the last session served");
    else $display("pl_egress_tb: running %0d cycles of random traffic and kills", run_cycles);
    for (cycle = 1; cycle <= run_cycles + DRAIN; cycle++) begin
      draining = cycle > run_cycles;
      @(posedge clk);
      #0.1;
      drive_inputs();
      @(negedge clk);
      observe();

      if (cycle % (storm_test ? 3000 : 30000) == 0)
        $display(
            "  cycle %0d: sent %0d, killed %0d (written dead %0d), gate %0d",
            cycle,
            sent_count,
            killed_count,
            dropped_count,
            gate_count
        );
    end

    // Account for every message
    foreach (queue[s]) begin
      foreach (queue[s][i]) begin
        if (!entries[queue[s][i]].killed) fail($sformatf("seq %0d never sent", queue[s][i]));
      end
    end
    if (response_expect.size() != 0)
      fail($sformatf("%0d responses missing", response_expect.size()));
    if (unwind_expect.size() != 0) fail($sformatf("%0d unwinds missing", unwind_expect.size()));
    for (int s = 0; s < 4; s++)
    if (free_credit[s] != 8)
      fail($sformatf("session %0d ends with %0d credits", s, free_credit[s]));
    if (gate_stats != gate_count)
      fail($sformatf("gate cancel pulses %0d, sent %0d", gate_stats, gate_count));
    if (gate_done != gate_count)
      fail($sformatf("gate cancels out of the FIFO %0d, sent %0d", gate_done, gate_count));
    if (sent_count == 0 || killed_count == 0 || dropped_count == 0 || paired_writes == 0 ||
        paired_drops == 0)
      fail("coverage: some outcome never happened");
    foreach (response_expect[seq]) begin
      if (entries[seq].killed) fail($sformatf("seq %0d killed without a KILLED reject", seq));
    end
    if (storm_test || hold_test) begin
      $display("pl_egress_tb: %0d starts held behind dead entries, up to %0d ahead, %0d cycles of slack at least",
               hold_checks, hold_worst_dead, hold_worst_slack);
      if (hold_checks == 0) fail("no start was held behind dead entries");
    end
    if (storm_test) begin
      if (dropped_count <= 64) fail("storm: fewer than 65 dead writes");
    end
    if (hold_test) begin
      $display("pl_egress_tb: live message of session 3 first presented in cycle %0d, K + %0d",
               hold_start, hold_start - HOLD_RELEASE);
      if (hold_start == 0) fail("hold: the live message never started");
      else if (hold_start > HOLD_RELEASE + 4 * HOLD_DEAD + 4)
        fail($sformatf("hold: first beat in K + %0d, after K + 32", hold_start - HOLD_RELEASE));
      else if (hold_start != HOLD_RELEASE + 4 * HOLD_DEAD + 4)
        fail($sformatf("hold coverage: first beat in K + %0d, the case of K + 32 was not reached",
                       hold_start - HOLD_RELEASE));
    end
    $display("pl_egress_tb: sent %0d, killed %0d (written dead %0d), gate %0d", sent_count,
             killed_count, dropped_count, gate_count);
    $display("pl_egress_tb: %0d cycles with two lane writes, %0d with both written dead",
             paired_writes, paired_drops);
    if (errors == 0) $display("PASS pl_egress_tb");
    else $fatal(1, "FAIL pl_egress_tb: %0d errors", errors);
    $finish;
  end

endmodule

// Ack-deadline wheel cycle model

package pl_ack_wheel_model_pkg;

  localparam int NUM_SESSIONS = 4;
  localparam int START_DEPTH = 8;
  localparam int REPORT_DEPTH = 4;

  typedef enum int {
    OP_NONE,
    OP_LINK_START,
    OP_LINK_MOVED,
    OP_REMOVE,
    OP_LOAD,
    OP_STEP
  } op_kind_e;

  typedef struct {
    op_kind_e        kind;
    int              timer;
    int              session;
    longint unsigned due_tick;
    int              bucket;
    longint unsigned lap;
  } op_t;

  typedef struct {
    int              timer;
    longint unsigned due_tick;
    longint unsigned captured;
    bit              withdrawn;
  } start_t;

  typedef struct {
    int              timer;
    longint unsigned offered;
    bit              withdrawn;
  } report_t;

  typedef struct {
    int              timer;
    longint unsigned ready;
  } unlink_t;

  // One wheel, stepped once per cycle with the inputs the wheel samples in that cycle. Cycle 0
  // is the first cycle with reset released, and tick k begins in cycle k * tick_cycles.
  class pl_ack_wheel_model;
    int              bucket_w;
    int              tick_w;
    int              lap_w;
    int              timers;
    int              buckets;
    longint unsigned tick_cycles;
    longint unsigned sweep_cycles;
    bit              laps_on;

    // Register and on/off state
    longint unsigned cycle;
    longint unsigned timeout;
    bit              was_on;
    longint unsigned on_since;
    longint unsigned sweep_end;
    bit              linked_since_sweep;

    // Queues
    start_t          starts       [NUM_SESSIONS][$];
    int              last_session;
    unlink_t         unlinks      [$];
    report_t         reports      [$];

    // Timer RAMs as a linked list per bucket
    bit              linked       [];
    longint unsigned due_tick     [];
    int              bucket_of    [];
    int              next         [];
    int              previous     [];
    int              head         [];
    longint unsigned lap_word     [];

    // Walk
    longint unsigned walk_tick;
    bit              loaded;
    int              cursor;
    bit              running_lap_valid;
    longint unsigned running_lap;
    bit              relink_pending;
    op_t             relink;
    bit              turn_walk;
    op_t             writing;

    // Counts for the tests
    longint unsigned count_loads;
    longint unsigned count_passes;
    longint unsigned count_steps;
    longint unsigned count_step_passes;
    longint unsigned count_ends;
    longint unsigned count_skips;
    longint unsigned count_links;
    longint unsigned count_reports;
    longint unsigned count_lap_writes;

    longint unsigned count_start_issues;

    // Links into the bucket of a load whose write stage is in the load's issue cycle, in the
    // cycle after the load's write stage, or in the end cycle, and links into another bucket
    // in the end cycle
    longint unsigned link_beside     [4];
    longint unsigned load_issued_at;
    int              load_bucket;

    // Offer and start issue of the current cycle
    bit              offer_valid;
    int              offer_timer;
    bit              start_issued;

    function new(int bucket_w, int tick_w, int due_w, int timers, bit laps_on);
      this.bucket_w = bucket_w;
      this.tick_w = tick_w;
      this.lap_w = due_w - bucket_w;
      this.timers = timers;
      this.buckets = 1 << bucket_w;
      this.tick_cycles = 64'd1 << tick_w;
      this.sweep_cycles = timers / 4;
      this.laps_on = laps_on;
      linked = new[timers];
      due_tick = new[timers];
      bucket_of = new[timers];
      next = new[timers];
      previous = new[timers];
      head = new[buckets];
      lap_word = new[buckets];
      foreach (lap_word[b]) lap_word[b] = 0;
      count_loads = 0;
      count_passes = 0;
      count_steps = 0;
      count_step_passes = 0;
      count_ends = 0;
      count_skips = 0;
      count_links = 0;
      count_reports = 0;
      count_lap_writes = 0;
      count_start_issues = 0;
      for (int k = 0; k < 4; k++) link_beside[k] = 0;
      reset();
    endfunction

    function void reset();
      cycle = 0;
      timeout = 0;
      was_on = 1'b0;
      on_since = 0;
      sweep_end = sweep_cycles - 1;
      linked_since_sweep = 1'b0;
      last_session = NUM_SESSIONS - 1;
      walk_tick = 0;
      turn_walk = 1'b0;
      clear_timers();
    endfunction

    // Clear what a stop or a reset clears. The lap words stay, as the first link sets each.
    function void clear_timers();
      foreach (starts[s]) starts[s].delete();
      unlinks.delete();
      reports.delete();
      foreach (linked[t]) linked[t] = 1'b0;
      foreach (head[b]) head[b] = -1;
      loaded = 1'b0;
      cursor = -1;
      running_lap_valid = 1'b0;
      relink_pending = 1'b0;
      writing.kind = OP_NONE;
    endfunction

    function longint unsigned tick_of(longint unsigned at);
      return at / tick_cycles;
    endfunction

    function longint unsigned lap_of(longint unsigned tick);
      return (tick >> bucket_w) & ((64'd1 << lap_w) - 1);
    endfunction

    function bit lap_after(longint unsigned a, longint unsigned b);
      longint unsigned difference;
      difference = (a - b) & ((64'd1 << lap_w) - 1);
      return difference != 0 && difference < (64'd1 << (lap_w - 1));
    endfunction

    function int bucket_of_tick(longint unsigned tick);
      return int'(tick % longint'(buckets));
    endfunction

    function bit running(longint unsigned at);
      return was_on && at > on_since && at > sweep_end;
    endfunction

    function bit sweeping(longint unsigned at);
      return at <= sweep_end;
    endfunction

    // Hold of one session in this cycle, with the register's value in the cycle
    function bit hold(int session, longint unsigned value);
      return starts[session].size() >= START_DEPTH || (sweeping(cycle) && value != 0);
    endfunction

    function longint unsigned due_tick_of(longint unsigned start, longint unsigned value);
      return (start + value + tick_cycles - 4) / tick_cycles;
    endfunction

    function int link_bucket(longint unsigned due);
      if (due > walk_tick) return bucket_of_tick(due);
      return bucket_of_tick(loaded ? walk_tick + 1 : walk_tick);
    endfunction

    function void link_timer(int timer, longint unsigned due, int bucket);
      if (head[bucket] >= 0) previous[head[bucket]] = timer;
      next[timer] = head[bucket];
      previous[timer] = -1;
      head[bucket] = timer;
      linked[timer] = 1'b1;
      due_tick[timer] = due;
      bucket_of[timer] = bucket;
      linked_since_sweep = 1'b1;
      count_links++;
    endfunction

    function void remove_timer(int timer);
      if (!linked[timer]) return;
      if (cursor == timer) cursor = next[timer];
      if (previous[timer] >= 0) next[previous[timer]] = next[timer];
      else head[bucket_of[timer]] = next[timer];
      if (next[timer] >= 0) previous[next[timer]] = previous[timer];
      linked[timer] = 1'b0;
    endfunction

    function void lower_running(longint unsigned lap);
      if (!running_lap_valid || lap_after(running_lap, lap)) running_lap = lap;
      running_lap_valid = 1'b1;
    endfunction

    // Lap write of a link that found its timer not linked, before the link itself
    function void link_lap(int bucket, longint unsigned due, bit walk_loaded, int walk_bucket);
      longint unsigned lap;
      lap = lap_of(due);
      if (walk_loaded && bucket == walk_bucket) begin
        lower_running(lap);
      end else if (head[bucket] < 0) begin
        lap_word[bucket] = lap;
        count_lap_writes++;
      end else if (lap_after(lap_word[bucket], lap)) begin
        lap_word[bucket] = lap;
        count_lap_writes++;
      end
    endfunction

    function void withdraw(int timer);
      foreach (starts[s]) begin
        foreach (starts[s][i]) begin
          if (starts[s][i].timer == timer) starts[s][i].withdrawn = 1'b1;
        end
      end
      foreach (reports[i]) begin
        if (reports[i].timer == timer) reports[i].withdrawn = 1'b1;
      end
      if (relink_pending && relink.timer == timer) relink_pending = 1'b0;
    endfunction

    function bit unlink_queued(int timer);
      foreach (unlinks[i]) begin
        if (unlinks[i].timer == timer) return 1'b1;
      end
      return 1'b0;
    endfunction

    // Write stage of the operation issued in the cycle before
    function void write_stage(op_t op, op_t issued, bit walk_loaded, int walk_bucket);
      case (op.kind)
        OP_LINK_START: begin
          if (linked[op.timer]) begin
            remove_timer(op.timer);
          end else begin
            link_lap(op.bucket, op.due_tick, walk_loaded, walk_bucket);
            link_timer(op.timer, op.due_tick, op.bucket);
            foreach (starts[op.session][i]) begin
              if (starts[op.session][i].timer == op.timer) begin
                starts[op.session].delete(i);
                break;
              end
            end
          end
        end
        OP_LINK_MOVED: begin
          if (!linked[op.timer]) begin
            link_lap(op.bucket, op.due_tick, walk_loaded, walk_bucket);
            link_timer(op.timer, op.due_tick, op.bucket);
          end
        end
        OP_REMOVE: remove_timer(op.timer);
        OP_LOAD: begin
          if (laps_on && head[bucket_of_tick(walk_tick)] >= 0 &&
              lap_after(op.lap, lap_of(walk_tick))) begin
            count_passes++;
            walk_tick++;
            loaded = 1'b0;
            cursor = -1;
          end else begin
            cursor = head[bucket_of_tick(walk_tick)];
            running_lap_valid = 1'b0;
          end
        end
        OP_STEP: begin
          if (linked[op.timer]) begin
            bit unlinking;
            unlinking = unlink_queued(op.timer) || (issued.kind == OP_REMOVE &&
                                                    issued.timer == op.timer);
            if (unlinking) begin
              remove_timer(op.timer);
            end else if (due_tick[op.timer] <= walk_tick) begin
              report_t report;
              report.timer = op.timer;
              report.offered = cycle + 1;
              report.withdrawn = 1'b0;
              remove_timer(op.timer);
              reports.push_back(report);
              count_reports++;
            end else if (bucket_of_tick(due_tick[op.timer]) != bucket_of_tick(walk_tick)) begin
              relink_pending = 1'b1;
              relink.kind = OP_LINK_MOVED;
              relink.timer = op.timer;
              relink.due_tick = due_tick[op.timer];
              remove_timer(op.timer);
            end else begin
              count_step_passes++;
              lower_running(lap_of(due_tick[op.timer]));
              if (cursor == op.timer) cursor = next[op.timer];
            end
          end
        end
        default: ;
      endcase
    endfunction

    // Choose the operation of this cycle from the state at its start
    function op_t choose(ref bit dropping[NUM_SESSIONS], output bit end_chosen);
      op_t issue;
      bit  walk_busy;
      bit  walk_ready;
      int  chosen;
      issue.kind = OP_NONE;
      end_chosen = 1'b0;
      foreach (dropping[s]) dropping[s] = starts[s].size() != 0 && starts[s][0].withdrawn;
      walk_busy = writing.kind == OP_LOAD || writing.kind == OP_STEP || relink_pending;
      walk_ready = !walk_busy && ((!loaded && walk_tick <= tick_of(cycle)) ||
                                  (loaded && (cursor < 0 || reports.size() < REPORT_DEPTH)));
      chosen = -1;
      for (int i = 1; i <= NUM_SESSIONS && chosen < 0; i++) begin
        int s;
        bit in_write;
        s = (last_session + i) % NUM_SESSIONS;
        in_write = writing.kind == OP_LINK_START && writing.session == s;
        if (!dropping[s] && !in_write && starts[s].size() != 0 && starts[s][0].captured < cycle) begin
          chosen = s;
        end
      end

      if (unlinks.size() != 0 && unlinks[0].ready <= cycle) begin
        issue.kind = OP_REMOVE;
        issue.timer = unlinks[0].timer;
        void'(unlinks.pop_front());
      end else if (relink_pending) begin
        issue = relink;
        issue.bucket = link_bucket(relink.due_tick);
        relink_pending = 1'b0;
      end else if (chosen >= 0 && !(turn_walk && walk_ready)) begin
        issue.kind = OP_LINK_START;
        issue.timer = starts[chosen][0].timer;
        issue.session = chosen;
        issue.due_tick = starts[chosen][0].due_tick;
        issue.bucket = link_bucket(issue.due_tick);
        last_session = chosen;
        turn_walk = 1'b1;
      end else if (walk_ready) begin
        int  bucket;
        bit  aimed;
        bucket = bucket_of_tick(walk_tick);
        aimed = (writing.kind == OP_LINK_START || writing.kind == OP_LINK_MOVED) &&
            writing.bucket == bucket;
        if (!loaded && (head[bucket] >= 0 || aimed)) begin
          issue.kind = OP_LOAD;
          issue.bucket = bucket;
          loaded = 1'b1;
          count_loads++;
        end else if (!loaded) begin
          walk_tick++;
          count_skips++;
        end else if (cursor >= 0) begin
          issue.kind = OP_STEP;
          issue.timer = cursor;
          count_steps++;
        end else begin
          end_chosen = 1'b1;
          walk_tick++;
          loaded = 1'b0;
          count_ends++;
        end
        turn_walk = 1'b0;
      end
      return issue;
    endfunction

    // Run one cycle. Inputs are those the wheel samples in the cycle; the report offered in
    // the cycle is left in offer_valid and offer_timer before the take is applied.
    function void step(longint unsigned value, bit start_valid[NUM_SESSIONS],
                       int start_timer[NUM_SESSIONS], bit unlink_valid, int unlink_timer,
                       bit take);
      bit  stopping;
      bit  run;
      bit  dropping[NUM_SESSIONS];
      start_t dropped[NUM_SESSIONS];
      bit  end_chosen;
      bit  walk_loaded;
      int  walk_bucket;
      op_t issue;

      // Follow the register
      timeout = value;
      stopping = value == 0 && was_on;
      if (value != 0 && !was_on) begin
        was_on = 1'b1;
        on_since = cycle;
      end
      run = running(cycle);
      offer_valid = 1'b0;
      start_issued = 1'b0;

      // Stop in the cycle of a write of 0. The operation chosen is dropped, but a start chosen
      // still moves the session round robin and the turn is kept.
      if (stopping) begin
        if (run) begin
          bit turn;
          turn = turn_walk;
          issue = choose(dropping, end_chosen);
          start_issued = issue.kind == OP_LINK_START;
          turn_walk = turn;
        end
        was_on = 1'b0;
        clear_timers();
        if (linked_since_sweep) sweep_end = cycle + 1 + sweep_cycles;
        linked_since_sweep = 1'b0;
        walk_tick = tick_of(cycle);
        cycle++;
        return;
      end
      if (!run) begin
        walk_tick = tick_of(cycle);
        loaded = 1'b0;
        cursor = -1;
      end

      // Choose from the state at the start of the cycle
      walk_loaded = loaded;
      walk_bucket = bucket_of_tick(walk_tick);
      issue.kind = OP_NONE;
      end_chosen = 1'b0;
      foreach (dropping[s]) dropping[s] = 1'b0;
      if (run) issue = choose(dropping, end_chosen);
      foreach (dropped[s]) if (dropping[s]) dropped[s] = starts[s][0];

      // Queue the unlink arriving now
      if (run && unlink_valid) begin
        unlink_t unlink;
        unlink.timer = unlink_timer;
        unlink.ready = cycle + 1;
        unlinks.push_back(unlink);
      end

      // Note a link into the bucket of the load beside it
      start_issued = issue.kind == OP_LINK_START;
      if (start_issued) count_start_issues++;
      if ((writing.kind == OP_LINK_START || writing.kind == OP_LINK_MOVED) && run) begin
        if (issue.kind == OP_LOAD && writing.bucket == issue.bucket) link_beside[0]++;
        if (cycle == load_issued_at + 2 && writing.bucket == load_bucket) link_beside[1]++;
        if (end_chosen && writing.bucket == walk_bucket) link_beside[2]++;
        if (end_chosen && writing.bucket != walk_bucket) link_beside[3]++;
      end
      if (issue.kind == OP_LOAD) begin
        load_issued_at = cycle;
        load_bucket = issue.bucket;
      end

      // Write stage, then the lap reads and writes of this cycle
      if (run) write_stage(writing, issue, walk_loaded, walk_bucket);
      if (issue.kind == OP_LOAD) issue.lap = lap_word[issue.bucket];
      if (end_chosen && running_lap_valid) begin
        lap_word[walk_bucket] = running_lap;
        count_lap_writes++;
      end
      if (end_chosen) running_lap_valid = 1'b0;
      if (!run) issue.kind = OP_NONE;
      writing = issue;

      // Drop withdrawn heads. A start that its write stage linked has already left its queue.
      for (int s = 0; s < NUM_SESSIONS; s++) begin
        if (dropping[s] && starts[s].size() != 0 && starts[s][0].withdrawn &&
            starts[s][0].captured == dropped[s].captured && starts[s][0].timer == dropped[s].timer) begin
          void'(starts[s].pop_front());
        end
      end

      // Capture the starts of this cycle
      if (value != 0) begin
        for (int s = 0; s < NUM_SESSIONS; s++) begin
          if (start_valid[s]) begin
            start_t start;
            start.timer = start_timer[s];
            start.due_tick = due_tick_of(cycle, value);
            start.captured = cycle;
            start.withdrawn = 1'b0;
            starts[s].push_back(start);
          end
        end
      end

      // Offer the head report, then withdraw for the unlink of this cycle
      if (reports.size() != 0 && reports[0].offered <= cycle) begin
        if (reports[0].withdrawn) begin
          void'(reports.pop_front());
        end else begin
          offer_valid = 1'b1;
          offer_timer = reports[0].timer;
          if (take) void'(reports.pop_front());
        end
      end
      if (unlink_valid) withdraw(unlink_timer);
      cycle++;
    endfunction

    // Print the queues and the walk, to follow a mismatch
    function void show();
      $display("  model: walk tick %0d loaded %0d cursor %0d turn %0d writing %s timer %0d, %0d unlinks queued",
               walk_tick, loaded, cursor, turn_walk, writing.kind.name(), writing.timer, unlinks.size());
      foreach (starts[s]) begin
        foreach (starts[s][i]) begin
          $display("  model: session %0d start %0d timer %0d captured %0d withdrawn %0d linked %0d", s, i,
                   starts[s][i].timer, starts[s][i].captured, starts[s][i].withdrawn,
                   linked[starts[s][i].timer]);
        end
      end
      foreach (unlinks[i]) $display("  model: unlink timer %0d ready %0d", unlinks[i].timer, unlinks[i].ready);
    endfunction

    function int running_timers();
      int count;
      count = 0;
      foreach (linked[t]) count += int'(linked[t]);
      return count;
    endfunction

  endclass

endpackage

// Admission arbiter tests

// Keep the given ports backlogged with one kind of message for a number of cycles
task automatic keep_backlogged(bit [NUM_PORTS-1:0] ports, int unsigned session, pl_msg_type_e mtype,
                               longint count);
  repeat (count) begin
    for (int p = 0; p < NUM_PORTS; p++)
    if (ports[p] && backlog(p) < 6) offer(p, session, mtype, cycle);
    @(negedge clk);
  end
endtask

// An idle order is granted 10 cycles after its head is offered
task automatic test_latency();
  int unsigned errors_at_start;
  errors_at_start = errors;
  $display("test latency: one order on an idle arbiter, each port and session");
  for (int p = 0; p < NUM_PORTS; p++) begin
    reset_all();
    configure(1 + p % 8, 0, 0);
    offer(p, p % NUM_SESSIONS, (p % 3 == 0) ? MSG_CANCEL : MSG_NEW, 3);
    run_until_idle(200);
    expect_true(grant_cycle_log.size() == 1, $sformatf(
                "port %0d: %0d grants, expected 1", p, grant_cycle_log.size()));
    if (grant_cycle_log.size() != 0)
      expect_true(grant_cycle_log[0] == first_head_cycle[p] + GRANT_LATENCY, $sformatf(
                  "port %0d: head offered in cycle %0d, popped in cycle %0d",
                  p,
                  first_head_cycle[p],
                  grant_cycle_log[0]
                  ));
  end
  finish_test("latency", errors_at_start);
endtask

// Every split of 16 requests across the 4 sessions gives each session its grant at once
task automatic test_splits();
  int unsigned errors_at_start;
  int unsigned splits;
  int unsigned ports[NUM_PORTS];
  errors_at_start = errors;
  splits = 0;
  $display("test splits: every split of 16 requests across 4 sessions");
  reset_all();
  configure(1, 0, 0);
  for (int n0 = 0; n0 <= 16; n0++) begin
    for (int n1 = 0; n0 + n1 <= 16; n1++) begin
      for (int n2 = 0; n0 + n1 + n2 <= 16; n2++) begin
        int unsigned count[NUM_SESSIONS];
        int unsigned first_log;
        longint offered;
        count[0] = n0;
        count[1] = n1;
        count[2] = n2;
        count[3] = 16 - n0 - n1 - n2;

        // Shuffle which ports go to which session
        for (int p = 0; p < NUM_PORTS; p++) ports[p] = p;
        for (int p = NUM_PORTS - 1; p > 0; p--) begin
          int unsigned other;
          int unsigned swap;
          other = rand_below(p + 1);
          swap = ports[p];
          ports[p] = ports[other];
          ports[other] = swap;
        end
        begin
          int index;
          index = 0;
          for (int s = 0; s < NUM_SESSIONS; s++)
          for (int k = 0; k < count[s]; k++) begin
            offer(ports[index], s, MSG_NEW, cycle);
            index++;
          end
        end
        offered   = cycle + 1;
        first_log = grant_cycle_log.size();
        run_until_idle(400);

        // Each session with requests is granted in the first grant cycle
        for (int s = 0; s < NUM_SESSIONS; s++) begin
          bit found;
          int unsigned granted;
          found   = 1'b0;
          granted = 0;
          for (int i = first_log; i < grant_cycle_log.size(); i++) begin
            if (grant_session_log[i] != s) continue;
            granted++;
            if (grant_cycle_log[i] == offered + GRANT_LATENCY) found = 1'b1;
          end
          expect_true(granted == count[s], $sformatf(
                      "split %0d/%0d/%0d/%0d: session %0d granted %0d of %0d",
                      count[0],
                      count[1],
                      count[2],
                      count[3],
                      s,
                      granted,
                      count[s]
                      ));
          if (count[s] != 0)
            expect_true(found, $sformatf(
                        "split %0d/%0d/%0d/%0d: session %0d missed the first grant cycle",
                        count[0],
                        count[1],
                        count[2],
                        count[3],
                        s
                        ));
        end
        splits++;
        if (splits % 200 == 0) $display("  splits: %0d done, %0d errors", splits, errors);
      end
    end
  end
  $display("  splits: %0d done", splits);
  finish_test("splits", errors_at_start);
endtask

// Equal tags are served in port order, and priority cancels go first
task automatic test_ties();
  int unsigned errors_at_start;
  errors_at_start = errors;
  $display("test ties: equal start tags, then priority cancels ahead of orders");
  reset_all();
  configure(3, 0, 0);
  for (int p = NUM_PORTS - 1; p >= 0; p--) offer(p, 1, MSG_NEW, 5);
  run_until_idle(400);
  for (int i = 0; i < NUM_PORTS; i++)
    expect_true(
        i < grant_port_log.size() && grant_port_log[i] == i, $sformatf(
        "tie grant %0d went to port %0d", i, (i < grant_port_log.size()) ? grant_port_log[i] : -1));

  reset_all();
  configure(3, 65536, 4);
  run_cycles(8);
  for (int p = 0; p < NUM_PORTS; p++) offer(p, 2, (p >= 8) ? MSG_CANCEL : MSG_NEW, cycle);
  run_until_idle(400);
  for (int i = 0; i < NUM_PORTS; i++) begin
    int unsigned expected;
    expected = (i < 8) ? i + 8 : i - 8;
    expect_true(i < grant_port_log.size() && grant_port_log[i] == expected, $sformatf(
                "grant %0d went to port %0d, expected %0d",
                i,
                (i < grant_port_log.size()) ? grant_port_log[i] : -1,
                expected
                ));
  end
  finish_test("ties", errors_at_start);
endtask

// Stale copies of a granted head waste no grant
task automatic test_stale();
  int unsigned errors_at_start;
  longint offered;
  errors_at_start = errors;
  $display("test stale: ten ports with one order each on one session");
  reset_all();
  configure(1, 0, 0);
  for (int p = 1; p <= 10; p++) offer(p, 0, MSG_NEW, 5);
  run_until_idle(400);
  offered = first_head_cycle[1];
  for (int i = 0; i < SESSION_CREDITS; i++)
    expect_true(
        i < grant_cycle_log.size() && grant_cycle_log[i] == offered + GRANT_LATENCY + i
                  && grant_port_log[i] == i + 1,
        $sformatf(
        "grant %0d: port %0d in cycle %0d, expected port %0d in cycle %0d",
        i,
        (i < grant_port_log.size()) ? grant_port_log[i] : -1,
        (i < grant_cycle_log.size()) ? grant_cycle_log[i] : -1,
        i + 1,
        offered + GRANT_LATENCY + i
        ));

  // A deep queue whose next message is for another session
  $display("test stale: mixed sessions behind one head");
  reset_all();
  configure(2, 0, 0);
  for (int k = 0; k < 8; k++) offer(4, k % 2, MSG_NEW, 5);
  for (int k = 0; k < 4; k++) offer(5, 0, MSG_NEW, 5);
  for (int k = 0; k < 4; k++) offer(6, 1, MSG_REPLACE, 5);
  for (int k = 0; k < 6; k++) offer(7, k % 4, MSG_CANCEL, 5);
  run_until_idle(600);
  expect_true(grant_count == 22, $sformatf("%0d grants, expected 22", grant_count));
  finish_test("stale", errors_at_start);
endtask

// Virtual time takes the start tag the winning word carried, so stale wins leave it behind
task automatic test_virtual_time();
  int unsigned errors_at_start;
  int first;
  errors_at_start = errors;
  $display("test virtual time: four stale grants of one port, then two idle ports");
  reset_all();
  configure(1, 0, 0);
  offer(0, 0, MSG_NEW, 2);
  run_until_idle(200);
  for (int k = 0; k < 4; k++) offer(1, 0, MSG_NEW, cycle);
  run_until_idle(200);
  expect_true(grant_count == 5, $sformatf("%0d grants, expected 5", grant_count));
  $display("  session 0 virtual time %0d, port 0 finish tag %0d", virtual_time[0],
           finish_tag[0][0]);

  // Every word of port 1 carried start tag 0, so port 0 is still one charge ahead
  first = grant_port_log.size();
  offer(2, 0, MSG_NEW, cycle);
  offer(0, 0, MSG_NEW, cycle);
  run_until_idle(200);
  expect_true(grant_port_log.size() == first + 2 && grant_port_log[first] == 2, $sformatf(
              "after the stale grants port %0d went first, expected port 2",
              (grant_port_log.size() > first) ? grant_port_log[first] : -1
              ));
  finish_test("virtual_time", errors_at_start);
endtask

// A port with one cancel token gets one priority grant, not one per copy in flight
task automatic test_cancel_tokens();
  int unsigned errors_at_start;
  int unsigned flood_grants;
  int unsigned window;
  int unsigned tokens;
  errors_at_start = errors;
  $display("test cancel tokens: one token against a cancel flood");
  reset_all();
  configure(15, 0, 0);
  cfg.port_weight[15] = 1;
  cfg.port_cancel_depth[15] = 1;
  cfg.port_cancel_rate[15] = 65536 / 1000;
  loose = 1'b1;

  // Let one token build up, then flood
  run_cycles(1100);
  fork
    keep_backlogged(16'h7FFF, 0, MSG_NEW, 240);
    keep_backlogged(16'h8000, 0, MSG_CANCEL, 240);
  join
  window = 40;
  flood_grants = grants_of(15, 0, window);
  $display("  port 15 has %0d of the first %0d grants", flood_grants, window);
  expect_true(grant_count >= window, $sformatf("only %0d grants", grant_count));
  expect_true(flood_grants <= 2, $sformatf(
              "port 15 took %0d of the first %0d grants with one token", flood_grants, window));
  run_until_idle(4000);

  // Long flood: priority grants never exceed the tokens earned
  $display("test cancel tokens: long flood at one token per 2000 cycles");
  reset_all();
  configure(15, 0, 0);
  cfg.port_weight[15] = 1;
  cfg.port_cancel_depth[15] = 2;
  cfg.port_cancel_rate[15] = 65536 / 2000;
  loose = 1'b1;
  fork
    keep_backlogged(16'h7FFF, 0, MSG_NEW, 40000);
    keep_backlogged(16'h8000, 0, MSG_CANCEL, 40000);
  join
  tokens = 40000 / 2000 + 1;
  flood_grants = grants_of(15, 0, grant_port_log.size());
  begin
    real share;
    real bound;
    share = (1.0 / 131072.0) / (1.0 / 131072.0 + 15.0 / 17476.0);
    bound = tokens + share * grant_port_log.size() + 11.0 * (1.0 + 16.0 * share) + 1.0;
    $display("  port 15: %0d grants of %0d, bound %0.1f", flood_grants, grant_port_log.size(),
             bound);
    expect_true(real'(flood_grants) <= bound, $sformatf(
                "port 15 took %0d grants, bound %0.1f", flood_grants, bound));
  end
  run_until_idle(4000);
  finish_test("cancel_tokens", errors_at_start);
endtask

// Priority cancels leave the virtual time alone, so orders keep their fair order under overload
task automatic test_priority_cancels();
  localparam int unsigned WARMUP = 400;
  localparam int unsigned CANCEL_PORTS = 4;
  localparam int unsigned STALE_GRANTS = 5;
  int unsigned errors_at_start;
  int unsigned first;
  int unsigned bound;
  int unsigned worst;
  int unsigned worst_waiting;
  int unsigned worst_winner;
  int unsigned orders[NUM_PORTS];
  int unsigned cancels;
  errors_at_start = errors;
  $display("test priority cancels: 16 ports backlogged with orders, ports 0 to 3 also cancel");
  reset_all();
  configure(1, 0, 0);
  for (int p = 0; p < CANCEL_PORTS; p++) begin
    cfg.port_cancel_rate[p] = 4096;
    cfg.port_cancel_depth[p] = 1;
  end
  loose = 1'b1;

  // Keep every order queue full, so no cancel is ever offered at order class
  repeat (8000) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      int unsigned queued_orders;
      int unsigned queued_cancels;
      queued_orders  = order_queue[p].size();
      queued_cancels = cancel_queue[p].size();
      foreach (pending[p][i]) begin
        if (pending[p][i].msg.mtype == MSG_CANCEL) queued_cancels++;
        else queued_orders++;
      end
      if (queued_orders < ORDER_QUEUE_DEPTH) offer(p, 0, MSG_NEW, cycle);
      else if (p < CANCEL_PORTS && queued_cancels < CANCEL_QUEUE_DEPTH)
        offer(p, 0, MSG_CANCEL, cycle);
    end
    @(negedge clk);
  end

  // Past the first credits a grant needs a credit back from egress, which sends a beat a
  // cycle, so no 10 cycles hold more than 5 grants and K is 5. At equal weights the
  // fairness bound then allows any port 2 * (K + 1) orders while a port that sends only
  // orders waits.
  bound = 2 * (STALE_GRANTS + 1);
  first = 0;
  while (first < grant_cycle_log.size() && grant_cycle_log[first] < WARMUP) first++;
  worst = 0;
  worst_waiting = 0;
  worst_winner = 0;
  for (int waiting = CANCEL_PORTS; waiting < NUM_PORTS; waiting++) begin
    int unsigned since[NUM_PORTS];
    for (int p = 0; p < NUM_PORTS; p++) since[p] = 0;
    for (int i = first; i < grant_port_log.size(); i++) begin
      int unsigned p;
      if (grant_queue_log[i] != QUEUE_ORDER) continue;
      p = grant_port_log[i];
      if (p == waiting) begin
        for (int q = 0; q < NUM_PORTS; q++) since[q] = 0;
        continue;
      end
      since[p]++;
      if (since[p] > worst) begin
        worst = since[p];
        worst_waiting = waiting;
        worst_winner = p;
      end
    end
  end

  // Count what each port got after the warm-up
  cancels = 0;
  for (int p = 0; p < NUM_PORTS; p++) orders[p] = 0;
  for (int i = first; i < grant_port_log.size(); i++) begin
    if (grant_queue_log[i] == QUEUE_ORDER) orders[grant_port_log[i]]++;
    else cancels++;
  end
  begin
    string line;
    line = "";
    for (int p = 0; p < NUM_PORTS; p++) line = {line, $sformatf(" %0d", orders[p])};
    $display("  %0d priority cancels, orders of ports 0 to 15:%s", cancels, line);
  end
  $display("  most orders of one port while another waits: %0d (port %0d while port %0d waits)",
           worst, worst_winner, worst_waiting);

  // Check the scenario carried priority cancels, then the bound
  expect_true(cancels * 100 >= grant_cycle_log[grant_cycle_log.size()-1] - WARMUP, $sformatf(
              "only %0d priority cancels", cancels));
  expect_true(worst <= bound, $sformatf(
              "port %0d got %0d orders while port %0d waited, bound %0d",
              worst_winner,
              worst,
              worst_waiting,
              bound
              ));
  run_until_idle(4000);
  finish_test("priority_cancels", errors_at_start);
endtask

// A port sending only priority cancels runs its tag at most 2^20 ahead of the virtual time
task automatic test_priority_lead();
  int unsigned errors_at_start;
  int first;
  errors_at_start = errors;
  $display("test priority lead: 24 priority cancels on an idle session, then orders");
  reset_all();
  configure(1, 65536, 4);
  run_cycles(8);
  for (int k = 0; k < 24; k++) offer(0, 1, MSG_CANCEL, cycle);
  run_until_idle(400);

  // Eight cancels reach the limit at weight 1 and the rest go uncharged
  $display("  port 0 finish tag %0d, virtual time %0d", u_dut.tag_finish[0][1],
           u_dut.tag_virtual[1]);
  expect_true(u_dut.tag_virtual[1] == '0, $sformatf(
              "priority grants moved the virtual time to %0d", u_dut.tag_virtual[1]));
  expect_true(u_dut.tag_finish[0][1] == TAG_W'(PRIORITY_LEAD), $sformatf(
              "port 0 finish tag %0d after 24 cancels, expected %0d", u_dut.tag_finish[0][1],
              PRIORITY_LEAD));

  // Port 1 starts 2^20 behind, so its first four orders go ahead of port 0's first
  first = grant_port_log.size();
  for (int k = 0; k < 8; k++) begin
    offer(0, 1, MSG_NEW, cycle + 4 * k);
    offer(1, 1, MSG_NEW, cycle + 4 * k);
  end
  run_until_idle(800);
  expect_true(grant_port_log.size() == first + 16, $sformatf(
              "%0d order grants, expected 16", grant_port_log.size() - first));
  for (int i = first; i < first + 4 && i < grant_port_log.size(); i++)
    expect_true(grant_port_log[i] == 1, $sformatf(
                "order grant %0d went to port %0d, expected port 1", i - first, grant_port_log[i]));
  finish_test("priority_lead", errors_at_start);
endtask

// Lowering the depth below the tokens a bucket holds caps the count from the next cycle
task automatic test_cancel_depth();
  localparam int unsigned PORT = 5;
  localparam int unsigned FULL_DEPTH = 8;
  localparam int unsigned LOW_DEPTH = 1;
  int unsigned errors_at_start;
  errors_at_start = errors;
  $display("test cancel depth: depth %0d to %0d on a full bucket of port %0d", FULL_DEPTH,
           LOW_DEPTH, PORT);
  reset_all();
  configure(1, 0, 0);
  cfg.port_cancel_rate[PORT]  = RATE_W'(17'h1FFFF);
  cfg.port_cancel_depth[PORT] = DEPTH_W'(FULL_DEPTH);
  run_cycles(100);
  expect_true(u_dut.bucket_tokens[PORT] == DEPTH_W'(FULL_DEPTH), $sformatf(
              "bucket holds %0d tokens after 100 idle cycles, expected %0d",
              u_dut.bucket_tokens[PORT], FULL_DEPTH));

  // The count made under the old depth stands for one cycle, then the new depth caps it
  cfg.port_cancel_depth[PORT] = DEPTH_W'(LOW_DEPTH);
  expect_true(u_dut.bucket_tokens[PORT] == DEPTH_W'(FULL_DEPTH), $sformatf(
              "bucket holds %0d tokens in the first cycle of depth %0d, expected %0d",
              u_dut.bucket_tokens[PORT], LOW_DEPTH, FULL_DEPTH));
  repeat (50) begin
    @(negedge clk);
    expect_true(u_dut.bucket_tokens[PORT] <= DEPTH_W'(LOW_DEPTH), $sformatf(
                "bucket holds %0d tokens under depth %0d", u_dut.bucket_tokens[PORT], LOW_DEPTH));
  end
  $display("  bucket holds %0d tokens at depth %0d", u_dut.bucket_tokens[PORT], LOW_DEPTH);
  finish_test("cancel_depth", errors_at_start);
endtask

// Tags wrap many times while some ports sleep, and sleepers neither jump ahead nor starve
task automatic test_wrap_idle();
  int unsigned errors_at_start;
  int unsigned first;
  int unsigned got;
  errors_at_start = errors;
  $display("test wrap: tags wrap while ports 2, 3 and 4 sleep");
  reset_all();
  configure(1, 0, 0);
  offer(2, 0, MSG_NEW, 2);
  offer(3, 0, MSG_NEW, 2);
  offer(4, 1, MSG_NEW, 2);
  run_until_idle(200);

  // Ports 0 and 1 push session 0's virtual time through many wraps
  keep_backlogged(16'h0003, 0, MSG_NEW, 9000);
  $display("  %0d grants, virtual time of session 0 is %0d (%0d wraps)", grant_count,
           virtual_time[0], virtual_time[0] >> TAG_W);
  expect_true((virtual_time[0] >> TAG_W) >= 4, "virtual time wrapped fewer than 4 times");

  // A sleeper returns and gets a third of the grants, within the fairness bound
  first = grant_port_log.size();
  keep_backlogged(16'h0007, 0, MSG_NEW, 1200);
  got = grants_of(2, first, first + 240);
  $display("  port 2 after sleeping: %0d of 240 grants", got);
  expect_true(got >= 57 && got <= 103, $sformatf("port 2 got %0d of 240 grants", got));

  // Another returns at a different phase, while session 1 was idle all along
  first = grant_port_log.size();
  keep_backlogged(16'h0018, 0, MSG_NEW, 1);
  keep_backlogged(16'h000F, 0, MSG_NEW, 1200);
  got = grants_of(3, first, first + 240);
  $display("  port 3 after sleeping: %0d of 240 grants", got);
  expect_true(got >= 37 && got <= 83, $sformatf("port 3 got %0d of 240 grants", got));
  run_until_idle(4000);
  finish_test("wrap_idle", errors_at_start);
endtask

// Credits run out, return in batches, through the lane, and to gate cancels
task automatic test_credits();
  int unsigned errors_at_start;
  longint granted;
  errors_at_start = errors;
  $display("test credits: exhaustion while egress holds");
  reset_all();
  configure(4, 0, 0);
  egress_hold[0] = 1'b1;
  keep_backlogged(16'hFFFF, 0, MSG_NEW, 400);
  expect_true(grant_count == SESSION_CREDITS, $sformatf(
              "%0d grants with egress held, expected %0d", grant_count, SESSION_CREDITS));
  egress_hold[0] = 1'b0;
  batch_percent  = 70;
  keep_backlogged(16'hFFFF, 0, MSG_NEW, 2000);
  granted = grant_count;
  expect_true(granted > 400, $sformatf("only %0d grants after release", granted));

  $display("test credits: every credit back through lane rejects");
  reject_percent = 100;
  keep_backlogged(16'hFFFF, 0, MSG_NEW, 1000);
  expect_true(grant_count > granted + 100, "grants stopped while the lane rejects");
  reject_percent = 20;

  $display("test credits: gate cancels take credits ahead of grants");
  gate_enable  = 1'b1;
  gate_percent = 30;
  keep_backlogged(16'hFFFF, 0, MSG_NEW, 3000);
  gate_enable = 1'b0;
  $display("  %0d gate grants", gate_grants);
  expect_true(gate_grants > 20, $sformatf("only %0d gate grants", gate_grants));
  run_until_idle(4000);
  finish_test("credits", errors_at_start);
endtask

// Reset in mid-traffic, with grants and credits in flight, then offers at once
task automatic test_reset_traffic();
  int unsigned errors_at_start;
  errors_at_start = errors;
  $display("test reset: reset with every session busy, then offers in the first cycles");
  for (int round = 0; round < 3; round++) begin
    reset_all();
    configure(1 + round, 0, 0);
    stall_percent  = 30;
    reject_percent = 10;
    repeat (200 + 37 * round) begin
      for (int p = 0; p < NUM_PORTS; p++)
      if (backlog(p) < 6)
        offer(p, rand_below(NUM_SESSIONS), chance(30) ? MSG_CANCEL : MSG_NEW, cycle);
      @(negedge clk);
    end
    $display("  round %0d: reset after %0d grants", round, grant_count);
    reset_all();
    configure(2, 0, 0);
    for (int p = 0; p < NUM_PORTS; p++) offer(p, p % NUM_SESSIONS, MSG_NEW, 0);
    run_until_idle(400);
    expect_true(grant_count == NUM_PORTS, $sformatf(
                "%0d grants after the reset, expected %0d", grant_count, NUM_PORTS));
    for (int i = 0; i < NUM_SESSIONS && i < grant_cycle_log.size(); i++)
    expect_true(grant_cycle_log[i] == first_head_cycle[grant_port_log[i]] + GRANT_LATENCY,
                $sformatf(
                "first grants after the reset in cycle %0d, head offered in cycle %0d",
                grant_cycle_log[i],
                first_head_cycle[grant_port_log[i]]
                ));
  end
  finish_test("reset", errors_at_start);
endtask

// Random traffic on random weights, rates and back-pressure
task automatic test_random(int unsigned rounds);
  int unsigned errors_at_start;
  errors_at_start = errors;
  for (int round = 0; round < rounds; round++) begin
    int unsigned load[NUM_PORTS];
    int unsigned cancel_percent[NUM_PORTS];
    int unsigned session_mask[NUM_PORTS];
    reset_all();
    configure(1, 0, 0);

    // Odd rounds use fractional cancel rates, whose bucket timing only bounds are given for
    loose = round % 2 == 1;
    for (int p = 0; p < NUM_PORTS; p++) begin
      cfg.port_weight[p] = WEIGHT_W'(rand_below(16));
      case (rand_below(
          3
      ))
        0: cfg.port_cancel_rate[p] = 0;
        1: cfg.port_cancel_rate[p] = RATE_W'(65536 + rand_below(65536));
        default: cfg.port_cancel_rate[p] = loose ? RATE_W'(rand_below(8000)) : 0;
      endcase
      cfg.port_cancel_depth[p] = DEPTH_W'(rand_below(4));

      // Only a bucket that can never run dry has token timing the specification fixes
      if (!loose && cfg.port_cancel_rate[p] != 0)
        cfg.port_cancel_depth[p] = DEPTH_W'(14 + rand_below(100));
      load[p] = rand_below(100);
      cancel_percent[p] = rand_below(100);
      session_mask[p] = 1 + rand_below(15);
    end
    pop_percent = 30 + rand_below(71);
    reject_percent = rand_below(30);
    stall_percent = rand_below(50);
    batch_percent = rand_below(60);
    gate_enable = rand_below(2) == 1;
    gate_percent = rand_below(4);
    run_cycles(8);
    if (trace)
      for (int p = 0; p < NUM_PORTS; p++)
      $display(
          "trace config port %0d weight %0d cancel rate %0d depth %0d",
          p,
          cfg.port_weight[p],
          cfg.port_cancel_rate[p],
          cfg.port_cancel_depth[p]
      );
    $display("test random: round %0d (%s), lane pops %0d%%, rejects %0d%%, stalls %0d%%", round,
             loose ? "checked by rule" : "checked by grant", pop_percent, reject_percent,
             stall_percent);
    repeat (6000) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        int unsigned session;
        if (backlog(p) >= 10 || !chance(load[p])) continue;
        do session = rand_below(NUM_SESSIONS); while (!session_mask[p][session]);
        offer(p, session, chance(cancel_percent[p]) ? MSG_CANCEL : (chance(20
              ) ? MSG_REPLACE : MSG_NEW), cycle);
      end
      @(negedge clk);
    end
    gate_enable = 1'b0;
    run_until_idle(20000);
    $display("  round %0d: %0d grants, %0d gate grants, %0d errors so far", round, grant_count,
             gate_grants, errors);
  end
  finish_test("random", errors_at_start);
endtask

// Shares of every 4,096-message window at weights 1 to 8
task automatic test_fairness(int unsigned windows);
  int unsigned errors_at_start;
  int unsigned total_weight;
  int unsigned weights[NUM_PORTS];
  int unsigned counts[NUM_PORTS];
  int unsigned target;
  real worst;
  int unsigned worst_port;
  errors_at_start = errors;
  $display("test fairness: 16 ports backlogged on session 0, weights 1 to 8 twice");
  reset_all();
  configure(1, 0, 0);
  loose = 1'b1;
  total_weight = 0;
  for (int p = 0; p < NUM_PORTS; p++) begin
    weights[p] = 1 + p % 8;
    cfg.port_weight[p] = WEIGHT_W'(weights[p]);
    total_weight += weights[p];
  end
  target = 4096 * windows;
  while (grant_count < target + 64) begin
    keep_backlogged(16'hFFFF, 0, MSG_NEW, 1000);
    $display("  fairness: %0d of %0d grants", grant_count, target);
  end

  // Slide a 4,096-grant window over the whole run
  for (int p = 0; p < NUM_PORTS; p++) counts[p] = 0;
  worst = 0.0;
  worst_port = 0;
  for (int i = 0; i < target; i++) begin
    counts[grant_port_log[i]]++;
    if (i >= 4096) counts[grant_port_log[i-4096]]--;
    if (i >= 4095) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        real deviation;
        deviation = real'(counts[p]) - 4096.0 * real'(weights[p]) / real'(total_weight);
        if (deviation < 0) deviation = -deviation;
        if (deviation > worst) begin
          worst = deviation;
          worst_port = p;
        end
      end
    end
  end
  $display("  fairness: worst window deviation %0.1f messages (%0.2f%%) on port %0d", worst,
           100.0 * worst / 4096.0, worst_port);
  expect_true(worst <= 0.02 * 4096.0, $sformatf(
              "window deviation %0.1f messages above 2%% of 4096", worst));

  // The specification's bound in steady state is 27 messages
  expect_true(worst <= 27.0, $sformatf(
              "window deviation %0.1f messages above the bound of 27", worst));
  finish_test("fairness", errors_at_start);
  running = 1'b0;
endtask

// Test selection
initial begin
  string test_name;
  int unsigned seed;
  int unsigned rounds;
  errors = 0;
  checks = 0;
  tests_passed = 0;
  tests_failed = 0;
  running = 1'b0;
  next_client_id = 1;
  rst_n = 1'b0;
  cfg = '0;
  if (!$value$plusargs("test=%s", test_name)) test_name = "directed";
  if (!$value$plusargs("seed=%d", seed)) seed = 1;
  if (!$value$plusargs("rounds=%d", rounds)) rounds = 4;
  trace = $test$plusargs("trace");
  if (!$value$plusargs("refund_delay=%d", refund_delay)) refund_delay = 0;
  rng_state = seed * 2654435761 + 12345;
  if (rng_state == 0) rng_state = 1;
  $display("arbiter testbench: test %s, seed %0d", test_name, seed);

  if (test_name == "directed" || test_name == "latency") test_latency();
  if (test_name == "directed" || test_name == "ties") test_ties();
  if (test_name == "directed" || test_name == "stale") test_stale();
  if (test_name == "directed" || test_name == "virtual_time") test_virtual_time();
  if (test_name == "directed" || test_name == "credits") test_credits();
  if (test_name == "directed" || test_name == "cancel_tokens") test_cancel_tokens();
  if (test_name == "directed" || test_name == "cancel_depth") test_cancel_depth();
  if (test_name == "directed" || test_name == "wrap_idle") test_wrap_idle();
  if (test_name == "directed" || test_name == "priority_cancels") test_priority_cancels();
  if (test_name == "directed" || test_name == "priority_lead") test_priority_lead();
  if (test_name == "directed" || test_name == "reset") test_reset_traffic();
  if (test_name == "splits") test_splits();
  if (test_name == "random") test_random(rounds);
  if (test_name == "fairness") test_fairness(6);

  $display("arbiter testbench: %0d checks, %0d errors", checks, errors);
  if (tests_passed + tests_failed == 0) begin
    $display("unknown test %s", test_name);
    tests_failed = 1;
  end
  $display("%0d passed, %0d failed", tests_passed, tests_failed);
  if (tests_failed != 0) $error("arbiter testbench failed");
  $finish;
end

// Top-level harness environment and stream models

#include "pl_tb_env.h"

#include <verilated.h>

#include <algorithm>

#include "Vpl_top_tb.h"
#include "pl_tb_model.h"

namespace pl {

namespace {

double uniform(Rng& rng) { return std::uniform_real_distribution<double>(0.0, 1.0)(rng); }

uint64_t pick(Rng& rng, uint64_t low, uint64_t high) {
  return std::uniform_int_distribution<uint64_t>(low, high)(rng);
}

uint64_t wide_get(const uint32_t* words, int index) {
  return uint64_t(words[2 * index]) | (uint64_t(words[2 * index + 1]) << 32);
}

void wide_set(uint32_t* words, int index, uint64_t value) {
  words[2 * index] = uint32_t(value);
  words[2 * index + 1] = uint32_t(value >> 32);
}

}  // namespace

// Stream source

void StreamSource::drive(Rng& rng, uint64_t cycle) {
  if (!presenting && !queue.empty() && queue.front().not_before <= cycle) {
    if (gap_prob <= 0.0 || uniform(rng) >= gap_prob) presenting = true;
  }
  tvalid = presenting;
  if (presenting && beat && beat == queue.front().pause_beat && cycle < queue.front().pause_until) tvalid = false;
  if (tvalid) {
    const Item& item = queue.front();
    tdata = item.beats[beat];
    tlast = beat + 1 == item.beats.size();
  } else {
    tdata = 0;
    tlast = false;
  }
}

bool StreamSource::sample(bool tready, uint64_t cycle, Item* done, bool* first) {
  *first = false;
  if (!(tvalid && tready)) return false;
  if (beat == 0) {
    first_cycle = cycle;
    *first = true;
    queue.front().accepted.clear();
  }
  queue.front().accepted.push_back(cycle);
  beat++;
  if (beat < queue.front().beats.size()) return false;
  *done = queue.front();
  queue.pop_front();
  beat = 0;
  presenting = false;
  return true;
}

void StreamSource::clear() {
  queue.clear();
  beat = 0;
  presenting = false;
  tvalid = false;
}

// Stream sink

void StreamSink::drive(Rng& rng, uint64_t cycle) {
  if (hold || cycle < stall_until) {
    tready = false;
    return;
  }
  tready = ready_prob >= 1.0 || uniform(rng) < ready_prob;
}

bool StreamSink::sample(bool tvalid, uint64_t tdata, bool tlast, uint64_t cycle, const char* what) {
  if (tvalid && !started) {
    started = true;
    start_cycle = cycle;
  }
  if (held_valid && !tvalid) report.fail(cycle, "%s: tvalid dropped before the beat was accepted", what);
  if (held_valid && tvalid && tdata != held_data) report.fail(cycle, "%s: tdata changed while tvalid waited", what);
  held_valid = tvalid && !tready;
  held_data = tdata;
  if (!(tvalid && tready)) return false;
  beats.push_back(tdata);
  return tlast;
}

void StreamSink::clear() {
  started = false;
  beats.clear();
  held_valid = false;
}

// AXI4-Lite master

void AxilMaster::drive(Rng& rng, uint64_t cycle, bool resetting) {
  // AXI masters keep their valids low in reset and start at the first edge after it
  if (resetting) {
    awvalid = wvalid = arvalid = false;
    bready = rready = false;
    return;
  }
  if (!current && !queue.empty()) {
    current = queue.front();
    queue.pop_front();
    current->issue_cycle = cycle;
    aw_done = w_done = ar_done = false;
    // Under backpressure, address and data may come in either order
    current->aw_at = cycle;
    current->w_at = cycle;
    if (ready_prob < 1.0) {
      current->aw_at += pick(rng, 0, 2);
      current->w_at += pick(rng, 0, 2);
    }
  }
  awvalid = wvalid = arvalid = false;
  if (current && current->write) {
    awvalid = !aw_done && cycle >= current->aw_at;
    wvalid = !w_done && cycle >= current->w_at;
    awaddr = current->addr;
    wdata = current->data;
    wstrb = current->strb;
  } else if (current) {
    arvalid = !ar_done;
    araddr = current->addr;
  }
  bool ready = ready_prob >= 1.0 || uniform(rng) < ready_prob;
  bready = ready;
  rready = ready;
}

void AxilMaster::sample(Env& env, int port, bool awready, bool wready, bool bvalid, int bresp, bool arready,
                        bool rvalid, uint32_t rdata_in, int rresp, uint64_t cycle) {
  if (!current) {
    if (bvalid || rvalid) report.fail(cycle, "%s: response without a request", name.c_str());
    return;
  }
  if (current->write) {
    if (awvalid && awready) aw_done = true;
    if (wvalid && wready) w_done = true;
    if (aw_done && w_done && current->accept_cycle == 0 && (awvalid || wvalid)) current->accept_cycle = cycle;
    if (bvalid && current->bvalid_cycle == 0) current->bvalid_cycle = cycle;
    if (rvalid) report.fail(cycle, "%s: read data during a write", name.c_str());
    if (bvalid && bready) {
      if (!(aw_done && w_done)) report.fail(cycle, "%s: write response before address and data", name.c_str());
      current->resp = bresp;
      current->done = true;
      current->done_cycle = cycle;
      env.model->on_reg_write(port, current->addr, current->data, bresp, current->accept_cycle, current->strb,
                              current->bvalid_cycle);
      current.reset();
    }
  } else {
    if (arvalid && arready) ar_done = true;
    if (bvalid) report.fail(cycle, "%s: write response during a read", name.c_str());
    if (rvalid && rready) {
      if (!ar_done) report.fail(cycle, "%s: read data before the address", name.c_str());
      current->rdata = rdata_in;
      current->resp = rresp;
      current->done = true;
      current->done_cycle = cycle;
      env.model->on_reg_read(port, current->addr, rdata_in, rresp, cycle);
      current.reset();
    }
  }
}

void AxilMaster::clear() {
  queue.clear();
  current.reset();
  awvalid = wvalid = arvalid = false;
}

void Strategy::clear() {
  ingress.clear();
  response.clear();
  next_seq = 0;
  live_tokens.clear();
}

void Session::clear() {
  egress.clear();
  mac_credit = kMacFrameCredit;
  echo.clear();
  faults.clear();
  last_echo_due = 0;
}

void Exchange::clear() {
  book.clear();
  last_time.clear();
  scheduled.clear();
  dropcopy.clear();
  refprice.clear();
  px_seq = 0;
}

// Environment

Env::Env(const Options& options) : opt(options), rng(options.seed) {
  // Take +verilator+rand+reset from the command line, which only the default context reads
  context = new VerilatedContext;
  context->randReset(Verilated::defaultContextp()->randReset());
  context->randSeed(int(options.seed & 0x7FFFFFFF));
  dut = new Vpl_top_tb(context);
  model.reset(new Model(options));
  model->tod_offset = options.tod_offset;
  strategies.resize(kPorts);
  for (int p = 0; p < kPorts; p++) strategies[p].port = p;
  sessions.resize(kSessions);
  for (int s = 0; s < kSessions; s++) {
    sessions[s].index = s;
    sessions[s].mac_100g = options.mac == "100g";
  }
  masters[DESK].name = "desk";
  masters[SAFETY].name = "safety";
  model->ring_sync = [this](uint64_t upto) { ring_sync(upto); };
  cycle_limit = options.watchdog ? options.watchdog : options.cycles * 20 + 200000;
  epoch_base = uint32_t((options.seed * 0x9E3779B97F4A7C15ULL) >> 40) & 0xFFFFFF;
  // Power up in reset, with checks off for the first edge. A held reset clears the random
  // power-up state at once in silicon, but the simulator clears it only at a clock edge when
  // the synchronized reset powers up low and never falls.
  context->assertOn(false);
  dut->clk = 0;
  dut->rst_n = 0;
  dut->eval();
  dut->clk = 1;
  dut->eval();
  dut->clk = 0;
  dut->eval();
  context->assertOn(true);

  // Release reset again so that the first reset of the test is an edge
  dut->rst_n = 1;
  dut->eval();
}

Env::~Env() {
  dut->final();
  delete dut;
  delete context;
}

void Env::drive_inputs() {
  dut->tod = cycle + opt.tod_offset;

  uint16_t valid = 0, last = 0, ready = 0;
  for (int p = 0; p < kPorts; p++) {
    Strategy& st = strategies[p];
    st.ingress.drive(rng, cycle);
    st.response.drive(rng, cycle);
    if (st.ingress.tvalid) valid |= 1u << p;
    if (st.ingress.tlast) last |= 1u << p;
    if (st.response.tready) ready |= 1u << p;
    wide_set(dut->ingress_tdata.data(), p, st.ingress.tdata);
  }
  dut->ingress_tvalid = valid;
  dut->ingress_tlast = last;
  dut->response_tready = ready;

  uint8_t evalid = 0, elast = 0, eready = 0;
  for (int s = 0; s < kSessions; s++) {
    Session& se = sessions[s];
    if (!se.mac_100g && se.mac_stall_prob > 0 && cycle >= se.egress.stall_until && uniform(rng) < se.mac_stall_prob)
      se.egress.stall_until = cycle + pick(rng, 50, 400);
    se.egress.drive(rng, cycle);

    // Replace random backpressure by the frame credit, which only a first beat waits for
    if (se.mac_100g) {
      bool open = !se.egress.hold && cycle >= se.egress.stall_until;
      se.egress.tready = open && (!se.egress.beats.empty() || se.mac_credit >= kMacFrameCredit);
    }
    se.echo.drive(rng, cycle);
    if (se.egress.tready) eready |= 1u << s;
    if (se.echo.tvalid) evalid |= 1u << s;
    if (se.echo.tlast) elast |= 1u << s;
    wide_set(dut->echo_tdata.data(), s, se.echo.tdata);
  }
  dut->egress_tready = eready;
  dut->echo_tvalid = evalid;
  dut->echo_tlast = elast;

  exchange.dropcopy.drive(rng, cycle);
  dut->dropcopy_tvalid = exchange.dropcopy.tvalid;
  dut->dropcopy_tdata = exchange.dropcopy.tdata;
  dut->dropcopy_tlast = exchange.dropcopy.tlast;
  exchange.refprice.drive(rng, cycle);
  dut->refprice_tvalid = exchange.refprice.tvalid;
  dut->refprice_tdata = exchange.refprice.tdata;
  dut->refprice_tlast = exchange.refprice.tlast;

  for (int m = 0; m < 2; m++) masters[m].drive(rng, cycle, in_reset);
  dut->desk_awvalid = masters[DESK].awvalid;
  dut->desk_awaddr = masters[DESK].awaddr;
  dut->desk_awprot = 0;
  dut->desk_wvalid = masters[DESK].wvalid;
  dut->desk_wdata = masters[DESK].wdata;
  dut->desk_wstrb = masters[DESK].wstrb;
  dut->desk_bready = masters[DESK].bready;
  dut->desk_arvalid = masters[DESK].arvalid;
  dut->desk_araddr = masters[DESK].araddr;
  dut->desk_arprot = 0;
  dut->desk_rready = masters[DESK].rready;
  dut->safety_awvalid = masters[SAFETY].awvalid;
  dut->safety_awaddr = masters[SAFETY].awaddr;
  dut->safety_awprot = 0;
  dut->safety_wvalid = masters[SAFETY].wvalid;
  dut->safety_wdata = masters[SAFETY].wdata;
  dut->safety_wstrb = masters[SAFETY].wstrb;
  dut->safety_bready = masters[SAFETY].bready;
  dut->safety_arvalid = masters[SAFETY].arvalid;
  dut->safety_araddr = masters[SAFETY].araddr;
  dut->safety_arprot = 0;
  dut->safety_rready = masters[SAFETY].rready;
}

void Env::sample_outputs() {
  bool resetting = !dut->rst_n;

  // Check that nothing is taken while reset is asserted
  if (resetting) {
    if (dut->ingress_tvalid & dut->ingress_tready)
      report.fail(cycle, "ingress beat accepted during reset (tready 0x%04x)", dut->ingress_tready);
    if (dut->echo_tvalid & dut->echo_tready) report.fail(cycle, "echo beat accepted during reset");
    if (dut->dropcopy_tvalid && dut->dropcopy_tready) report.fail(cycle, "drop-copy beat accepted during reset");
    if (dut->refprice_tvalid && dut->refprice_tready) report.fail(cycle, "price beat accepted during reset");
    if (dut->egress_tvalid) report.fail(cycle, "egress tvalid during reset");
    if (dut->session_inhibit != 0xF) report.fail(cycle, "session_inhibit 0x%x during reset", dut->session_inhibit);

    // The reset tests also check every ready, whether or not a transfer is offered
    if (strict_reset) {
      if (dut->desk_awready || dut->desk_wready || dut->desk_arready || dut->desk_bvalid || dut->desk_rvalid)
        report.fail(cycle, "desk port: a ready or response valid is high during reset (aw %d w %d ar %d b %d r %d)",
                    dut->desk_awready, dut->desk_wready, dut->desk_arready, dut->desk_bvalid, dut->desk_rvalid);
      if (dut->safety_awready || dut->safety_wready || dut->safety_arready || dut->safety_bvalid ||
          dut->safety_rvalid)
        report.fail(cycle, "safety port: a ready or response valid is high during reset (aw %d w %d ar %d b %d r %d)",
                    dut->safety_awready, dut->safety_wready, dut->safety_arready, dut->safety_bvalid,
                    dut->safety_rvalid);
      if (dut->ingress_tready || dut->echo_tready || dut->dropcopy_tready || dut->refprice_tready)
        report.fail(cycle, "a stream tready is high during reset");
    }
    if (dut->response_tvalid) report.fail(cycle, "response tvalid during reset");
    return;
  }

  // Check the initialization bound
  if (!first_ready_seen && (dut->ingress_tready || dut->dropcopy_tready || dut->refprice_tready)) {
    first_ready_seen = true;
    report.debug("[%8llu] first stream tready, %llu cycles after reset release", (unsigned long long)cycle,
                 (unsigned long long)(cycle - reset_release_cycle));
  }
  if (!first_ready_seen && cycle > reset_release_cycle + kSlots + 16 + 2)
    report.fail(cycle, "no stream tready %d cycles after reset release", kSlots + 18), first_ready_seen = true;

  // Strategy ports
  for (int p = 0; p < kPorts; p++) {
    Strategy& st = strategies[p];
    if (first_ready[p] == UINT64_MAX && ((dut->ingress_tready >> p) & 1)) first_ready[p] = cycle;
    StreamSource::Item done;
    bool first = false;
    bool ready = (dut->ingress_tready >> p) & 1;
    bool finished = st.ingress.sample(ready, cycle, &done, &first);
    if (first && st.ingress.queue.size() + (finished ? 1 : 0) > 0) {
      int id = finished ? done.id : st.ingress.queue.front().id;
      if (id >= 0) model->on_ingress_first(id, cycle);
    }
    if (finished && done.id >= 0) model->on_ingress_last(done.id, cycle);

    bool valid = (dut->response_tvalid >> p) & 1;
    uint64_t data = wide_get(dut->response_tdata.data(), p);
    bool last = (dut->response_tlast >> p) & 1;
    char what[32];
    std::snprintf(what, sizeof what, "response %d", p);
    if (st.response.sample(valid, data, last, cycle, what)) {
      model->on_response(p, st.response.beats, st.response.start_cycle, cycle);
      st.response.clear();
    } else if (valid && st.response.tready && st.response.beats.size() > 8) {
      report.fail(cycle, "response %d: message without tlast", p);
      st.response.clear();
    }
  }

  // Sessions
  egress_beat = false;
  for (int s = 0; s < kSessions; s++) {
    Session& se = sessions[s];
    bool valid = (dut->egress_tvalid >> s) & 1;
    uint64_t data = wide_get(dut->egress_tdata.data(), s);
    bool last = (dut->egress_tlast >> s) & 1;
    char what[32];
    std::snprintf(what, sizeof what, "egress %d", s);
    if (se.egress.started && !valid)
      report.fail(cycle, "egress %d: tvalid fell inside a message (Egress FIFOs)", s);

    // Charge a frame for each message start and count the window
    bool beat = valid && se.egress.tready;
    bool first_beat = beat && se.egress.beats.empty();
    egress_beat |= beat;
    if (se.mac_100g) {
      if (first_beat) se.mac_credit -= kMacFrameCredit;
      se.mac_credit = std::min(se.mac_credit + kMacCycleCredit, kMacFrameCredit + kMacCycleCredit - 1);
    }
    if (cycle >= window_from && cycle < window_to) {
      se.window_beats += beat;
      se.window_starts += first_beat;
    }
    bool complete = se.egress.sample(valid, data, last, cycle, what);
    if (complete) {
      std::vector<uint64_t> beats = se.egress.beats;
      uint64_t start = se.egress.start_cycle;
      se.egress.clear();
      model->on_egress(s, beats, start, cycle);
      exchange_on_egress(s, beats);

      // Schedule the echo with its fault
      EchoFault fault = ECHO_NORMAL;
      if (!se.faults.empty()) {
        fault = se.faults.front();
        se.faults.pop_front();
      }
      uint64_t due = cycle + pick(rng, se.echo_delay_min, se.echo_delay_max);
      if (fault == ECHO_DELAYED) due += 2000;
      if (due < se.last_echo_due) due = se.last_echo_due;
      se.last_echo_due = due;
      StreamSource::Item item;
      item.beats = beats;
      item.not_before = due;
      if (fault == ECHO_CORRUPT) item.beats[item.beats.size() - 1] ^= 1ULL << pick(rng, 0, 47);
      if (fault == ECHO_EXTRA) {
        StreamSource::Item extra = item;
        extra.beats[0] ^= 0x100;
        se.echo.queue.push_back(item);
        se.echo.queue.push_back(extra);
      } else if (fault == ECHO_DUPLICATE) {
        se.echo.queue.push_back(item);
        se.echo.queue.push_back(item);
      } else if (fault != ECHO_LOST) {
        se.echo.queue.push_back(item);
      }
    } else if (valid && se.egress.tready && se.egress.beats.size() > 4) {
      report.fail(cycle, "egress %d: message longer than 4 beats", s);
      se.egress.clear();
    }

    StreamSource::Item echo_done;
    bool first = false;
    if (se.echo.sample((dut->echo_tready >> s) & 1, cycle, &echo_done, &first))
      model->on_echo(s, echo_done.beats, cycle);

    bool level = (dut->session_inhibit >> s) & 1;
    if (level != inhibit[s]) {
      inhibit[s] = level;
      model->on_inhibit(s, level, cycle);
    }
  }

  // Drop copy and prices
  StreamSource::Item item;
  bool first = false;
  if (exchange.dropcopy.sample(dut->dropcopy_tready, cycle, &item, &first)) {
    last_dropcopy_cycle = cycle;
    if (cycle >= window_from && cycle < window_to) window_dropcopy++;
    model->on_dropcopy(item.beats, item.accepted, cycle);
  }
  if (exchange.refprice.sample(dut->refprice_tready, cycle, &item, &first)) model->on_price(item.beats, cycle);

  // Control ports
  masters[DESK].sample(*this, DESK, dut->desk_awready, dut->desk_wready, dut->desk_bvalid, dut->desk_bresp,
                       dut->desk_arready, dut->desk_rvalid, dut->desk_rdata, dut->desk_rresp, cycle);
  masters[SAFETY].sample(*this, SAFETY, dut->safety_awready, dut->safety_wready, dut->safety_bvalid,
                         dut->safety_bresp, dut->safety_arready, dut->safety_rvalid, dut->safety_rdata,
                         dut->safety_rresp, cycle);
}

void Env::tick() {
  dut->clk = 0;
  dut->eval();
  traffic_step();
  exchange_step();
  drive_inputs();
  dut->eval();
  sample_outputs();
  model->tick(cycle);
  if (!in_reset) ring_watch_step();
  dut->clk = 1;
  dut->eval();
  cycle++;
  context->timeInc(1);
  if ((cycle & 255) == 0) model->advance(cycle);
  if (cycle >= cycle_limit && !hung) {
    hung = true;
    report.fail(cycle, "cycle watchdog expired after %llu cycles", (unsigned long long)cycle);
  }
}

void Env::open_window(uint64_t cycles) {
  window_from = cycle;
  window_to = cycle + cycles;
  window_dropcopy = 0;
  for (auto& se : sessions) se.window_beats = se.window_starts = 0;
}

void Env::run(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles && !hung; i++) tick();
}

bool Env::run_until(const std::function<bool()>& done, uint64_t timeout, const char* what) {
  uint64_t end = cycle + timeout;
  while (!done()) {
    if (hung) return false;
    if (cycle >= end) {
      report.fail(cycle, "timed out after %llu cycles waiting for %s", (unsigned long long)timeout, what);
      return false;
    }
    tick();
  }
  return true;
}

void Env::reset(int cycles) {
  dut_reset_begin();
  dut_reset_end(cycles);
}

void Env::dut_reset_begin() {
  // Read the reports made before the reset while the ring still holds them
  if (!in_reset) model->settle(cycle);
  dut->rst_n = 0;
  dut->eval();
  in_reset = true;
  first_ready_seen = false;
  for (auto& c : first_ready) c = UINT64_MAX;
  for (auto& st : strategies) st.clear();
  for (auto& se : sessions) se.clear();
  exchange.clear();
  for (auto& m : masters) m.clear();
  for (int s = 0; s < kSessions; s++) inhibit[s] = true;
  ring_watch.clear();
  model->reset(cycle);
}

void Env::dut_reset_end(int cycles) {
  run(cycles);
  dut->rst_n = 1;
  in_reset = false;
  reset_release_cycle = cycle;
  resets++;
  model->release(cycle);
}

void Env::finish() {
  run(4);

  // Check the lane counters once the gate is quiet and no walk runs
  if (!hung && !in_reset && init_done_cycle) {
    uint64_t end = cycle + 256;
    int calm = 0;
    while (calm < 64 && cycle < end && !hung) {
      tick();
      calm = quiet() ? calm + 1 : 0;
    }
    uint32_t status = calm < 64 ? 0 : read(SAFETY, reg::STATUS);
    if (calm < 64)
      report.info("[%8llu] lane counters not checked at the end: traffic still in flight", (unsigned long long)cycle);
    else if (!(status & reg::STATUS_INIT_DONE))
      report.info("[%8llu] lane counters not checked at the end: initialization not done", (unsigned long long)cycle);
    else if (status & reg::STATUS_WALK_ACTIVE)
      report.info("[%8llu] lane counters not checked at the end: the walk still runs", (unsigned long long)cycle);
    else
      check_lane_counters();
  }

  model->settle(cycle);
  model->final_check(cycle);
}

void Env::check_lane_counters() {
  model->settle(cycle);

  // Probe each lane's never-used counter where the model's stands
  for (int lane = 0; lane < kLanes; lane++) {
    int index = model->handles_fresh(lane);
    if (index >= kLaneHandles) continue;
    uint32_t data[8];
    if (!table_read(DESK, TABLE_ORDER, uint32_t(2 * index + lane), data)) continue;
    bool zero = std::all_of(data, data + 8, [](uint32_t word) { return word == 0; });
    model->note_never_used(lane, zero, cycle);
  }
  run(8);
  model->settle(cycle);

  // Read and check the counters
  uint32_t lane_ops[kLanes];
  for (int lane = 0; lane < kLanes; lane++) lane_ops[lane] = read(SAFETY, reg::LANE_OPS + 4 * lane);
  uint32_t paired = read(SAFETY, reg::LANE_PAIRED);
  model->check_lane_stats(lane_ops, paired, cycle);
}

// Event ring watch

namespace {
// Cycles within which a trip record is in the ring after its time, with the writer behind and a read in its way
constexpr uint64_t kRingLag = 64;
constexpr uint64_t kRingPoll = 128;
constexpr uint32_t kRingKeep = 64;
}  // namespace

void RingWatch::clear() {
  seen = count = lost = 0;
  phase = 0;
  next_poll = 0;
  wanted = 0;
  urgent = false;
  count_op.reset();
  lost_op.reset();
  ops.clear();
}

// Each poll reads RING_COUNT and RING_LOST, then every record written since the last one. A record whose time is
// kRingLag cycles before the count read is sure to be counted, so the model then knows every report up to that cycle
void Env::ring_watch_step() {
  RingWatch& w = ring_watch;
  if (w.phase == 0) {
    bool due = w.urgent ? cycle >= w.wanted + kRingLag : cycle >= w.next_poll && model->wheel_busy();
    if (!due || !masters[SAFETY].idle()) return;
    w.count_op = post_read(SAFETY, reg::RING_BASE);
    w.lost_op = post_read(SAFETY, reg::RING_LOST);
    w.phase = 1;
    return;
  }
  if (w.phase == 1) {
    if (!w.count_op->done || !w.lost_op->done) return;
    w.asked = w.count_op->issue_cycle;
    w.count = w.count_op->rdata;
    if (w.count_op->resp) report.fail(cycle, "ring watch: RING_COUNT read answered SLVERR");
    if (w.lost_op->resp) report.fail(cycle, "ring watch: RING_LOST read answered SLVERR");
    // Records the writer may overwrite before they are read are given up
    if (w.count - w.seen > uint32_t(kRingKeep)) {
      model->on_ring_gap(w.count - kRingKeep - w.seen, cycle);
      w.seen = w.count - kRingKeep;
    }
    for (uint32_t n = w.seen; n != w.count; n++) {
      w.ops.push_back(post_write(SAFETY, reg::RING_BASE + 4, n % kRingDepth));
      for (int i = 0; i < 4; i++) w.ops.push_back(post_read(SAFETY, reg::RING_BASE + 0x10 + 4 * i));
    }
    w.phase = 2;
  }
  for (const auto& op : w.ops)
    if (!op->done) return;
  for (size_t i = 0; i + 5 <= w.ops.size(); i += 5) {
    uint32_t words[4];
    for (int k = 0; k < 4; k++) words[k] = w.ops[i + 1 + k]->rdata;
    TripRecord r = unpack_trip(words);
    // A record overwritten before it was read counts as lost. Its serial can be the same, but its time is then
    // later than the count read
    uint32_t n = w.seen + uint32_t(i / 5);
    if (r.serial != uint8_t(n) || r.tod > w.asked + opt.tod_offset + kRingLag) model->on_ring_gap(1, cycle);
    else model->on_ring_record(r, cycle);
  }
  w.ops.clear();

  // Records the ring queue lost were never written, and were registered before the RING_LOST read
  uint32_t lost = w.lost_op->rdata;
  if (lost != w.lost) model->on_ring_gap(lost - w.lost, cycle, w.lost_op->issue_cycle);
  w.lost = lost;
  w.seen = w.count;
  if (w.asked >= kRingLag && w.asked - kRingLag > model->ring_horizon) model->ring_horizon = w.asked - kRingLag;
  w.phase = 0;
  w.urgent = false;
  w.next_poll = cycle + kRingPoll;
}

// Runs the simulation until every missed-deadline report up to upto has been read
void Env::ring_sync(uint64_t upto) {
  if (in_reset) return;
  ring_watch.wanted = std::max(ring_watch.wanted, upto);
  if (ring_watch.phase == 0) ring_watch.urgent = true;
  run_until([&] {
    if (model->ring_horizon >= upto) return true;
    if (ring_watch.phase == 0) ring_watch.urgent = true;
    return false;
  }, (upto > cycle ? upto - cycle : 0) + kRingLag + 4000, "the event ring's missed-deadline records");
}

// Register access

std::shared_ptr<AxilMaster::Op> Env::post_write(int port, uint32_t addr, uint32_t data) {
  auto op = std::make_shared<AxilMaster::Op>();
  op->write = true;
  op->addr = addr;
  op->data = data;
  masters[port].queue.push_back(op);
  return op;
}

std::shared_ptr<AxilMaster::Op> Env::post_read(int port, uint32_t addr) {
  auto op = std::make_shared<AxilMaster::Op>();
  op->addr = addr;
  masters[port].queue.push_back(op);
  return op;
}

int Env::write(int port, uint32_t addr, uint32_t data) {
  auto op = post_write(port, addr, data);
  char what[64];
  std::snprintf(what, sizeof what, "%s write to 0x%04x", masters[port].name.c_str(), addr);
  if (!run_until([&] { return op->done; }, 2000, what)) return -1;
  return op->resp;
}

uint32_t Env::read(int port, uint32_t addr, int* resp) {
  auto op = post_read(port, addr);
  char what[64];
  std::snprintf(what, sizeof what, "%s read of 0x%04x", masters[port].name.c_str(), addr);
  if (!run_until([&] { return op->done; }, 2000, what)) {
    if (resp) *resp = -1;
    return 0;
  }
  if (resp) *resp = op->resp;
  return op->rdata;
}

bool Env::table_write(int port, int table, uint32_t index, const uint32_t data[8]) {
  for (int i = 0; i < 8; i++) write(port, reg::TABLE_DATA + 4 * i, data[i]);
  write(port, reg::TABLE_INDEX, index);
  auto go = post_write(port, reg::TABLE_CMD, uint32_t(table) | (1u << 4) | (1u << 8));
  run_until([&] { return go->done; }, 2000, "table command");
  last_table_decision = go->accept_cycle + Model::kGoToDecision;
  model->table_decided = last_table_decision;
  uint32_t cmd = 0;
  uint64_t start = cycle;
  do {
    cmd = read(port, reg::TABLE_CMD);
    if (hung || cycle - start > 4000) {
      report.fail(cycle, "table %d write of entry %u never finished", table, index);
      return false;
    }
  } while (cmd & (1u << 8));
  last_table_cmd = cmd;
  bool error = cmd & (1u << 9);
  model->on_table_write(port, table, index, data, error, cycle);
  return !error;
}

bool Env::table_read(int port, int table, uint32_t index, uint32_t data[8], uint64_t* go_cycle,
                     uint64_t* done_cycle) {
  write(port, reg::TABLE_INDEX, index);
  auto go = post_write(port, reg::TABLE_CMD, uint32_t(table) | (1u << 8));
  run_until([&] { return go->done; }, 2000, "table command");
  if (go_cycle) *go_cycle = go->accept_cycle;
  last_table_decision = go->accept_cycle + Model::kGoToDecision;
  uint32_t cmd = 0;
  uint64_t start = cycle;
  do {
    auto poll = post_read(port, reg::TABLE_CMD);
    run_until([&] { return poll->done; }, 2000, "table command status");
    cmd = poll->rdata;
    if (done_cycle) *done_cycle = poll->done_cycle;
    if (hung || cycle - start > 4000) {
      report.fail(cycle, "table %d read of entry %u never finished", table, index);
      return false;
    }
  } while (cmd & (1u << 8));
  last_table_cmd = cmd;
  for (int i = 0; i < 8; i++) data[i] = read(port, reg::TABLE_DATA + 4 * i);
  return !(cmd & (1u << 9));
}

// Traffic

int Env::send(int port, Msg m) {
  Strategy& st = strategies[port];
  if (m.type != MSG_HEARTBEAT) m.seq = st.next_seq++;
  return send_raw(port, pack_msg(m), m);
}

int Env::send_raw(int port, const std::vector<uint64_t>& beats, const Msg& intent) {
  int id = model->register_msg(port, intent, beats);
  StreamSource::Item item;
  item.beats = beats;
  item.id = id;
  strategies[port].ingress.queue.push_back(item);
  return id;
}

void Env::send_price(int symbol, uint32_t price, bool gap) {
  if (gap) exchange.px_seq += 3;
  PxRecord r;
  r.type = 1;
  r.symbol = symbol;
  r.seq = exchange.px_seq++;
  r.price = price;
  StreamSource::Item item;
  item.beats = pack_px(r);
  exchange.refprice.queue.push_back(item);
}

void Env::send_px_heartbeat() {
  PxRecord r;
  r.type = 2;
  StreamSource::Item item;
  item.beats = pack_px(r);
  exchange.refprice.queue.push_back(item);
}

void Env::send_dropcopy(const DcRecord& record, uint64_t delay) {
  exchange.scheduled.emplace(cycle + delay, record);
}

bool Env::quiet() const {
  for (const auto& st : strategies)
    if (st.ingress.depth()) return false;
  for (const auto& se : sessions)
    if (se.echo.depth() || se.egress.started) return false;
  if (!exchange.scheduled.empty() || exchange.dropcopy.depth() || exchange.refprice.depth()) return false;
  for (const auto& s : model->sent)
    if (s.accepted && s.expects_response && !s.responded) return false;
  return true;
}

bool Env::wait_quiet(uint64_t timeout) {
  uint64_t end = cycle + timeout;
  int calm = 0;
  while (calm < 64) {
    if (hung) return false;
    if (cycle >= end) {
      report.fail(cycle, "traffic did not drain within %llu cycles", (unsigned long long)timeout);
      int listed = 0;
      for (const auto& s : model->sent)
        if (s.accepted && s.expects_response && !s.responded && listed++ < 10)
          report.info("  no response yet: port %d %s seq %u (accepted at %llu)", s.port, type_name(s.intent.type),
                      s.intent.seq, (unsigned long long)s.last_cycle);
      for (int p = 0; p < kPorts; p++)
        if (strategies[p].ingress.depth())
          report.info("  port %d still has %zu messages to send", p, strategies[p].ingress.depth());
      return false;
    }
    tick();
    calm = quiet() ? calm + 1 : 0;
  }
  return true;
}

// Random strategy traffic

void Env::traffic_step() {
  // Reference prices move by a tick now and then
  if (strategies[0].traffic.enabled && strategies[0].traffic.price_prob > 0 &&
      uniform(rng) < strategies[0].traffic.price_prob && exchange.refprice.depth() < 2) {
    int symbol = 100 + int(pick(rng, 0, 63));
    uint32_t base = 10000 + 10 * symbol;
    send_price(symbol, base + uint32_t(pick(rng, 0, 4)) - 2);
  }
  for (auto& st : strategies) {
    Traffic& t = st.traffic;
    if (!t.enabled || int(st.ingress.depth()) >= t.max_queue || uniform(rng) >= t.rate) continue;
    double roll = uniform(rng);
    Msg m;
    m.session = t.sessions[pick(rng, 0, t.sessions.size() - 1)];
    if (roll < t.malformed_frac) {
      // Malformed message of a random kind
      std::vector<uint64_t> beats;
      int kind = pick(rng, 0, 3);
      Msg bad;
      bad.type = MSG_NEW;
      bad.session = m.session;
      bad.seq = st.next_seq;
      bad.qty = 1;
      beats = pack_msg(bad);
      if (kind == 0) beats[0] = (beats[0] & ~0xFULL) | 0x9;
      if (kind == 1) beats.pop_back();
      if (kind == 2) beats[0] |= 1ULL << 60;
      if (kind == 3) beats[2] &= 0xFFFFFFFFULL;
      if (kind >= 2) st.next_seq++;
      send_raw(st.port, beats, bad);
      continue;
    }
    roll -= t.malformed_frac;
    if (roll < t.heartbeat_frac) {
      m.type = MSG_HEARTBEAT;
      send(st.port, m);
      continue;
    }
    roll -= t.heartbeat_frac;
    std::vector<uint64_t> tokens;
    if (roll < t.cancel_frac + t.replace_frac) tokens = model->live_tokens(st.port);
    if (!tokens.empty()) {
      uint64_t token = tokens[pick(rng, 0, tokens.size() - 1)];
      const Order* o = model->order_by_token(token);
      if (!o) continue;
      m.token = token;
      m.session = o->session;
      if (roll < t.cancel_frac) {
        m.type = MSG_CANCEL;
      } else {
        m.type = MSG_REPLACE;
        m.side = o->side;
        m.account = o->account;
        m.slot = o->slot;
        m.symbol = o->symbol;
        m.price = o->price + int(pick(rng, 0, 4)) - 2;
        m.qty = o->qty + int(pick(rng, 0, 20)) - 8;
        if (int(m.qty) <= 0) m.qty = 1;
        if (t.price) m.price = t.price(m, rng);
      }
      m.client_id = (uint32_t(st.port) << 24) | st.client_counter++;
      send(st.port, m);
      continue;
    }
    if (t.slots.empty()) continue;
    int slot = t.slots[pick(rng, 0, t.slots.size() - 1)];
    m.type = MSG_NEW;
    m.slot = slot;
    m.side = pick(rng, 0, 1);
    m.client_id = (uint32_t(st.port) << 24) | st.client_counter++;
    model->fill_from_slot(&m, rng);
    if (t.price) m.price = t.price(m, rng);
    send(st.port, m);
  }
}

// Exchange model

void Env::exchange_on_egress(int session, const std::vector<uint64_t>& beats) {
  if (beats.empty()) return;
  ExchangePolicy& p = exchange.policy;
  Msg m = unpack_msg(beats);
  uint64_t token = m.token & kTokenMask;

  // The book follows every order even while the exchange stays silent
  if (!p.enabled || ((p.silent_sessions >> session) & 1)) {
    if (m.type == MSG_NEW) {
      ExchangeOrder o;
      o.token = token;
      o.session = session;
      o.side = m.side;
      o.symbol = m.symbol;
      o.price = m.price;
      o.qty = m.qty;
      exchange.book[token] = o;
    }
    return;
  }
  uint64_t when = cycle + pick(rng, p.delay_min, p.delay_max);
  auto at = [&](uint64_t t, const DcRecord& r) {
    // Keep records of one order in the order the exchange decided them
    uint64_t& last = exchange.last_time[r.token];
    if (t <= last) t = last + 1;
    last = t;
    exchange.scheduled.emplace(t, r);
  };
  DcRecord r;
  r.session = session;
  r.token = token;
  if (m.type == MSG_NEW) {
    ExchangeOrder o;
    o.token = token;
    o.session = session;
    o.side = m.side;
    o.symbol = m.symbol;
    o.price = m.price;
    o.qty = m.qty;
    r.side = m.side;
    r.symbol = m.symbol;
    r.price = m.price;
    r.qty = m.qty;
    if (uniform(rng) < p.exch_reject_prob) {
      r.type = DC_EXCH_REJECT;
      o.done = true;
      at(when, r);
      exchange.book[token] = o;
      return;
    }
    if (uniform(rng) >= p.lost_ack_prob) {
      r.type = DC_ACK;
      at(when, r);
    }
    if (uniform(rng) < p.fill_prob) {
      uint32_t q = o.qty;
      if (uniform(rng) < p.partial_prob && q > 1) q = pick(rng, 1, q - 1);
      bool over = uniform(rng) < p.overfill_prob;
      if (over) q = o.qty + 1;
      o.filled = q;
      r.type = DC_FILL;
      r.qty = q;
      r.cum = q;
      when += pick(rng, 4, 40);
      at(when, r);
      if (o.filled >= o.qty) o.done = true;
    }
    if (!o.done && uniform(rng) < p.unsolicited_prob) {
      r.type = DC_CANCELLED;
      r.solicited = 0;
      r.qty = o.qty;
      r.cum = o.filled;
      when += pick(rng, 4, 40);
      at(when, r);
      o.done = true;
    }
    if (uniform(rng) < p.unknown_token_prob) {
      DcRecord u = r;
      u.type = DC_FILL;
      u.token = token ^ (1ULL << 14);
      u.qty = 1;
      u.cum = 1;
      at(when + 5, u);
    }
    exchange.book[token] = o;
    return;
  }
  auto it = exchange.book.find(token);
  if (m.type == MSG_CANCEL || m.type == MSG_GATE_CANCEL) {
    if (it == exchange.book.end() || it->second.done) {
      r.type = DC_CANCEL_REJECT;
      if (it != exchange.book.end()) {
        r.side = it->second.side;
        r.symbol = it->second.symbol;
        r.price = it->second.price;
        r.qty = it->second.qty;
        r.cum = it->second.filled;
      }
    } else {
      ExchangeOrder& o = it->second;
      r.type = DC_CANCELLED;
      r.solicited = 1;
      r.side = o.side;
      r.symbol = o.symbol;
      r.price = o.price;
      r.qty = o.qty;
      r.cum = o.filled;
      o.done = true;
    }
    at(when, r);
    return;
  }
  if (m.type == MSG_REPLACE) {
    if (it == exchange.book.end() || it->second.done || m.qty <= it->second.filled ||
        (p.replace_reject_prob > 0 && uniform(rng) < p.replace_reject_prob)) {
      r.type = DC_REPLACE_REJECT;
      if (it != exchange.book.end()) {
        r.side = it->second.side;
        r.symbol = it->second.symbol;
        r.cum = it->second.filled;
      }
      r.price = m.price;
      r.qty = m.qty;
    } else {
      ExchangeOrder& o = it->second;
      o.price = m.price;
      o.qty = m.qty;
      r.type = DC_REPLACED;
      r.side = o.side;
      r.symbol = o.symbol;
      r.price = o.price;
      r.qty = o.qty;
      r.cum = o.filled;
    }
    at(when, r);
  }
}

void Env::exchange_step() {
  while (!exchange.scheduled.empty() && exchange.scheduled.begin()->first <= cycle) {
    StreamSource::Item item;
    item.beats = pack_dc(exchange.scheduled.begin()->second);
    exchange.dropcopy.queue.push_back(item);
    exchange.scheduled.erase(exchange.scheduled.begin());
  }
}

}  // namespace pl

// Top-level harness entry point

#include <verilated.h>

#include <cstdlib>
#include <cstring>

#include "pl_tb_env.h"
#include "pl_tb_model.h"
#include "pl_tb_scenarios.h"

using namespace pl;

namespace {

void usage() {
  std::printf(
      "usage: Vpl_top_tb [options] [+verilator+...]\n"
      "  --scenario=NAME     scenario to run (--scenario=list shows them)\n"
      "  --seed=N            random seed\n"
      "  --cycles=N          traffic cycles for random scenarios\n"
      "  --flood-port=P      flooding port for the flood scenario\n"
      "  --scope=S           port:N, account:N, session:N or global\n"
      "  --action=A          inhibit or cancel-on-kill\n"
      "  --fault=F           fault for the echo and drop-copy scenarios\n"
      "  --dc-latency=N      drop-copy lane latency in cycles\n"
      "  --watchdog=N        end the run as failed after N cycles\n"
      "  --expect-walk       kill: fail unless gate cancels are seen\n"
      "  --stall-session=N   kill: hold session N's egress through the walk\n"
      "  --trip-flood        flood: trip the flooding port with cancel-on-kill halfway\n"
      "  --ack-timeout=N     ack timeout in cycles written at bring-up (0 leaves the wheel off)\n"
      "  --walk-timeout=N    reset-during-walk: walk timeout in cycles (0 ends the walk only on completion)\n"
      "  --load=R            random: messages per cycle offered by each port\n"
      "  --targets           random: fail when a port's 99th-percentile gate latency is above 96\n"
      "  --no-backpressure   keep every ready high\n"
      "  --mac=M             session MACs: 25g (default) or 100g, one message start per 3.58 cycles\n"
      "  --mix=M             throughput: orders or cancels\n"
      "  --dropcopy=D        throughput: drop-copy stream full or idle\n"
      "  --sessions=S        throughput: random (each message) or port (port p on session p mod 4)\n"
      "  --layout-sizes      throughput: fit the tables of the layout build (64 slots, 32 handles a lane)\n"
      "  --scrub-pass        throughput: time scrub passes of both lanes under the load and check their bound\n"
      "  --wheel-off-on      throughput: turn the wheel off and on, after its timers are linked, before measuring\n"
      "  --flood-slot=N      flood: the flooding port sends its orders on slot N only\n"
      "  --quota=N           flood: port quota written at bring-up\n"
      "  --smp               turn self-match prevention on where the scenario allows\n"
      "  --smp-levels=N      ladder levels per symbol and side of the build (8)\n"
      "  --verbose           print every model event\n");
}

bool option(const char* arg, const char* name, std::string* value) {
  size_t n = std::strlen(name);
  if (std::strncmp(arg, name, n) != 0 || arg[n] != '=') return false;
  *value = arg + n + 1;
  return true;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Options opt;
  std::string value;
  for (int i = 1; i < argc; i++) {
    const char* a = argv[i];
    if (a[0] == '+') continue;
    if (option(a, "--scenario", &value)) opt.scenario = value;
    else if (option(a, "--seed", &value)) opt.seed = std::strtoull(value.c_str(), nullptr, 0);
    else if (option(a, "--cycles", &value)) opt.cycles = std::strtoull(value.c_str(), nullptr, 0);
    else if (option(a, "--flood-port", &value)) opt.flood_port = std::atoi(value.c_str());
    else if (option(a, "--scope", &value)) opt.scope = value;
    else if (option(a, "--action", &value)) opt.action = value;
    else if (option(a, "--fault", &value)) opt.fault = value;
    else if (option(a, "--dc-latency", &value)) opt.dc_latency = std::atoi(value.c_str());
    else if (option(a, "--watchdog", &value)) opt.watchdog = std::strtoull(value.c_str(), nullptr, 0);
    else if (!std::strcmp(a, "--expect-walk")) opt.expect_walk = true;
    else if (option(a, "--stall-session", &value)) opt.stall_session = std::atoi(value.c_str());
    else if (!std::strcmp(a, "--trip-flood")) opt.trip_flood = true;
    else if (option(a, "--ack-timeout", &value)) opt.ack_timeout = std::strtoul(value.c_str(), nullptr, 0);
    else if (option(a, "--walk-timeout", &value)) opt.walk_timeout = std::strtoul(value.c_str(), nullptr, 0);
    else if (option(a, "--load", &value)) opt.load = std::strtod(value.c_str(), nullptr);
    else if (!std::strcmp(a, "--targets")) opt.targets = true;
    else if (!std::strcmp(a, "--no-backpressure")) opt.backpressure = false;
    else if (!std::strcmp(a, "--smp")) opt.smp = true;
    else if (option(a, "--mac", &value)) opt.mac = value;
    else if (option(a, "--mix", &value)) opt.mix = value;
    else if (option(a, "--dropcopy", &value)) opt.dropcopy = value;
    else if (option(a, "--sessions", &value)) opt.sessions = value;
    else if (!std::strcmp(a, "--layout-sizes")) opt.layout_sizes = true;
    else if (!std::strcmp(a, "--scrub-pass")) opt.scrub_pass = true;
    else if (!std::strcmp(a, "--wheel-off-on")) opt.wheel_off_on = true;
    else if (option(a, "--flood-slot", &value)) opt.flood_slot = std::atoi(value.c_str());
    else if (option(a, "--quota", &value)) opt.quota = std::strtoul(value.c_str(), nullptr, 0);
    else if (option(a, "--smp-levels", &value)) opt.smp_levels = std::atoi(value.c_str());
    else if (!std::strcmp(a, "--verbose")) opt.verbose = true;
    else if (!std::strcmp(a, "--help")) {
      usage();
      return 0;
    } else {
      std::printf("unknown option %s\n", a);
      usage();
      return 2;
    }
  }
  if (opt.scenario == "list") {
    for (const auto& name : scenario_names()) std::printf("%s\n", name.c_str());
    return 0;
  }
  if (opt.flood_port < 0 || opt.flood_port >= kPorts) {
    std::printf("--flood-port must be 0 to 15\n");
    return 2;
  }
  int scope = 0;
  if (!parse_scope(opt.scope, &scope)) {
    std::printf("--scope must be port:N, account:N, session:N or global\n");
    return 2;
  }
  if (opt.action != "inhibit" && opt.action != "cancel-on-kill") {
    std::printf("--action must be inhibit or cancel-on-kill\n");
    return 2;
  }
  if (opt.mac != "25g" && opt.mac != "100g") {
    std::printf("--mac must be 25g or 100g\n");
    return 2;
  }
  if (opt.mix != "orders" && opt.mix != "cancels") {
    std::printf("--mix must be orders or cancels\n");
    return 2;
  }
  if (opt.sessions != "random" && opt.sessions != "port") {
    std::printf("--sessions must be random or port\n");
    return 2;
  }
  if (opt.dropcopy != "full" && opt.dropcopy != "idle") {
    std::printf("--dropcopy must be full or idle\n");
    return 2;
  }
  if (opt.smp_levels < 1 || opt.smp_levels > kSmpLevelsMax) {
    std::printf("--smp-levels must be 1 to %d\n", kSmpLevelsMax);
    return 2;
  }
  if (opt.dc_latency < 0) opt.dc_latency = kDcLaneLatency;
  report.verbose = opt.verbose;

  std::printf("Vpl_top_tb: scenario %s, seed %llu\n", opt.scenario.c_str(), (unsigned long long)opt.seed);
  Env env(opt);
  bool known = run_scenario(env, opt.scenario);
  if (!known) {
    std::printf("unknown scenario %s (--scenario=list shows them)\n", opt.scenario.c_str());
    std::printf("FAIL: scenario %s does not exist\n", opt.scenario.c_str());
    return 1;
  }
  env.finish();

  Model& m = *env.model;
  std::printf("summary: %llu cycles, %llu responses, %llu lane decisions checked, %llu messages sent, %llu drop-copy "
              "records applied, %llu echoes\n",
              (unsigned long long)env.cycle, (unsigned long long)m.responses, (unsigned long long)m.decisions,
              (unsigned long long)m.egress_messages, (unsigned long long)m.dropcopy_applied,
              (unsigned long long)m.echoes);
  if (m.deadline_reports)
    std::printf("missed-deadline reports: %llu, %llu in the exact cycle of a quiet lane, latest %llu cycles after its "
                "due time\n", (unsigned long long)m.deadline_reports, (unsigned long long)m.wheel_exact,
                (unsigned long long)m.deadline_latest);
  if (m.wheel_reports_exact() || m.wheel_reports_span() || m.wheel_buckets_passed())
    std::printf("wheel model: %llu reports placed at one cycle, %llu in a span of cycles (%llu of them widened by a "
                "lost ring span), %llu buckets passed on their lap\n", (unsigned long long)m.wheel_reports_exact(),
                (unsigned long long)m.wheel_reports_span(), (unsigned long long)m.wheel_reports_blind(),
                (unsigned long long)m.wheel_buckets_passed());
  if (m.wheel_late_inputs())
    std::printf("wheel model: %llu inputs arrived after it had passed their cycle\n",
                (unsigned long long)m.wheel_late_inputs());
  if (m.watch_lost)
    std::printf("ring watch: %llu trip records lost, %llu reports placed from the responses, %llu answers that may "
                "have come after a report\n", (unsigned long long)m.watch_lost, (unsigned long long)m.deadline_inferred,
                (unsigned long long)m.deadline_ambiguous);
  if (m.unwind_pending)
    std::printf("exposure: %llu limit rejects explained by a message killed on egress whose unwind may be pending\n",
                (unsigned long long)m.unwind_pending);
  if (m.smp.participation_writes)
    std::printf("self-match: %llu decisions checked, %llu SELF_MATCH and %llu SELF_MATCH_DEPTH rejects, %llu prices "
                "tracked and %llu removed, %llu ladder reads (%llu left to killed messages), %llu outcomes explained by "
                "messages killed on egress\n", (unsigned long long)m.smp.checked, (unsigned long long)m.smp.self_match,
                (unsigned long long)m.smp.depth, (unsigned long long)m.smp.inserts,
                (unsigned long long)m.smp.removals, (unsigned long long)m.smp.reads,
                (unsigned long long)m.smp.reads_skipped, (unsigned long long)m.smp.uncertain);
  if (!m.reason_count.empty()) {
    std::printf("rejects by reason:");
    for (const auto& kv : m.reason_count) std::printf(" %s %llu", reason_name(kv.first), (unsigned long long)kv.second);
    std::printf("\n");
  }
  if (report.errors || env.hung) {
    std::printf("FAIL: scenario %s seed %llu, %d error%s\n", opt.scenario.c_str(), (unsigned long long)opt.seed,
                report.errors, report.errors == 1 ? "" : "s");
    return 1;
  }
  std::printf("PASS: scenario %s seed %llu\n", opt.scenario.c_str(), (unsigned long long)opt.seed);
  return 0;
}

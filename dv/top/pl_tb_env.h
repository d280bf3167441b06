// Top-level harness environment

#pragma once

#include <memory>

#include "pl_tb.h"

class Vpl_top_tb;
class VerilatedContext;

namespace pl {

class Model;
class Env;

// AXI4-Stream source of whole messages
struct StreamSource {
  struct Item {
    std::vector<uint64_t> beats;
    int id = -1;
    uint64_t not_before = 0;
    std::vector<uint64_t> accepted;
    // Holds tvalid low before this beat, inside the message, until the cycle given
    size_t pause_beat = 0;
    uint64_t pause_until = 0;
  };
  std::deque<Item> queue;
  size_t beat = 0;
  bool presenting = false;
  double gap_prob = 0.0;
  uint64_t first_cycle = 0;
  bool tvalid = false;
  uint64_t tdata = 0;
  bool tlast = false;

  void drive(Rng& rng, uint64_t cycle);
  // Returns the finished item's id through done when the last beat is accepted
  bool sample(bool tready, uint64_t cycle, Item* done, bool* first);
  void clear();
  size_t depth() const { return queue.size(); }
};

// AXI4-Stream sink of whole messages
struct StreamSink {
  double ready_prob = 1.0;
  uint64_t stall_until = 0;
  bool hold = false;
  bool tready = false;
  bool started = false;
  uint64_t start_cycle = 0;
  std::vector<uint64_t> beats;
  // Holds the first beat seen with tvalid so a changed beat can be flagged
  uint64_t held_data = 0;
  bool held_valid = false;

  void drive(Rng& rng, uint64_t cycle);
  // Returns true when tlast is accepted
  bool sample(bool tvalid, uint64_t tdata, bool tlast, uint64_t cycle, const char* what);
  void clear();
};

// AXI4-Lite master with a queue of single accesses
struct AxilMaster {
  struct Op {
    bool write = false;
    uint32_t addr = 0;
    uint32_t data = 0;
    uint8_t strb = 0xF;
    uint32_t rdata = 0;
    int resp = 0;
    bool done = false;
    uint64_t issue_cycle = 0;
    uint64_t aw_at = 0;
    uint64_t w_at = 0;
    uint64_t accept_cycle = 0;
    uint64_t bvalid_cycle = 0;
    uint64_t done_cycle = 0;
  };
  std::string name;
  std::deque<std::shared_ptr<Op>> queue;
  std::shared_ptr<Op> current;
  bool aw_done = false;
  bool w_done = false;
  bool ar_done = false;
  double ready_prob = 1.0;

  // Signals
  bool awvalid = false, wvalid = false, bready = false, arvalid = false, rready = false;
  uint32_t awaddr = 0, wdata = 0, araddr = 0;
  uint8_t wstrb = 0xF;

  void drive(Rng& rng, uint64_t cycle, bool resetting);
  void sample(Env& env, int port, bool awready, bool wready, bool bvalid, int bresp, bool arready, bool rvalid,
              uint32_t rdata, int rresp, uint64_t cycle);
  void clear();
  bool idle() const { return !current && queue.empty(); }
};

// Strategy engine traffic profile
struct Traffic {
  bool enabled = false;
  double price_prob = 0.0;
  double rate = 0.05;
  double cancel_frac = 0.2;
  double replace_frac = 0.1;
  double heartbeat_frac = 0.02;
  double malformed_frac = 0.0;
  std::vector<int> sessions{0, 1, 2, 3};
  std::vector<int> slots;
  int max_queue = 2;
  // Sets the price of each new order and replace when given
  std::function<uint32_t(const Msg&, Rng&)> price;
};

struct Strategy {
  int port = 0;
  StreamSource ingress;
  StreamSink response;
  uint16_t next_seq = 0;
  Traffic traffic;
  std::vector<uint64_t> live_tokens;
  uint32_t client_counter = 0;
  void clear();
};

// Echo faults that a session encoder can apply to one message
enum EchoFault { ECHO_NORMAL, ECHO_DELAYED, ECHO_CORRUPT, ECHO_LOST, ECHO_DUPLICATE, ECHO_EXTRA };

// A 100GbE MAC takes each message as one minimum Ethernet frame of 84 bytes on the wire, which lasts
// 672 x 533 / 100,000 cycles (3.58176) at 533 MHz. Credit is counted in hundred-thousandths of a cycle.
constexpr uint64_t kMacFrameCredit = 672 * 533;
constexpr uint64_t kMacCycleCredit = 100000;

struct Session {
  int index = 0;
  StreamSink egress;
  StreamSource echo;
  int echo_delay_min = 2;
  int echo_delay_max = 12;
  std::deque<EchoFault> faults;
  uint64_t last_echo_due = 0;
  double mac_stall_prob = 0.0;

  // The 100GbE model holds only the first beat of a message, and only until a frame's credit is there. It keeps
  // less than one cycle of credit beyond one frame, so an idle wire banks nothing.
  bool mac_100g = false;
  uint64_t mac_credit = kMacFrameCredit;

  // Beats and message starts taken inside the measurement window
  uint64_t window_beats = 0;
  uint64_t window_starts = 0;
  void clear();
};

// Exchange behaviour
struct ExchangePolicy {
  bool enabled = true;
  int delay_min = 8;
  int delay_max = 40;
  double fill_prob = 0.3;
  double partial_prob = 0.5;
  double unsolicited_prob = 0.02;
  double exch_reject_prob = 0.01;
  double lost_ack_prob = 0.0;
  double overfill_prob = 0.0;
  double unknown_token_prob = 0.0;
  double gap_prob = 0.0;
  double replace_reject_prob = 0.0;
  uint32_t silent_sessions = 0;
};

struct ExchangeOrder {
  uint64_t token = 0;
  int session = 0;
  int side = 0;
  int symbol = 0;
  uint32_t price = 0;
  uint32_t qty = 0;
  uint32_t filled = 0;
  bool done = false;
};

struct Exchange {
  ExchangePolicy policy;
  std::map<uint64_t, ExchangeOrder> book;
  std::multimap<uint64_t, DcRecord> scheduled;
  std::map<uint64_t, uint64_t> last_time;
  StreamSource dropcopy;
  StreamSource refprice;
  uint32_t px_seq = 0;
  void clear();
};

// Reads the event ring on the safety port while the model waits for missed-deadline reports
struct RingWatch {
  uint32_t seen = 0;
  uint32_t count = 0;
  uint32_t lost = 0;
  int phase = 0;
  uint64_t next_poll = 0;
  uint64_t asked = 0;
  uint64_t wanted = 0;
  bool urgent = false;
  std::shared_ptr<AxilMaster::Op> count_op;
  std::shared_ptr<AxilMaster::Op> lost_op;
  std::vector<std::shared_ptr<AxilMaster::Op>> ops;
  void clear();
};

class Env {
 public:
  explicit Env(const Options& options);
  ~Env();

  Options opt;
  Rng rng;
  Vpl_top_tb* dut = nullptr;
  VerilatedContext* context = nullptr;
  std::unique_ptr<Model> model;
  uint64_t cycle = 0;
  uint64_t reset_release_cycle = 0;
  uint64_t init_done_cycle = 0;
  uint64_t last_dropcopy_cycle = 0;
  // TABLE_CMD as the last table command's final poll read it
  uint32_t last_table_cmd = 0;
  // Decision cycle of the last table command, taken as selected in its first offered cycle
  uint64_t last_table_decision = 0;
  bool in_reset = true;
  bool strict_reset = false;
  bool first_ready_seen = false;
  std::vector<Strategy> strategies;
  std::vector<Session> sessions;
  Exchange exchange;
  AxilMaster masters[2];
  uint64_t cycle_limit = 0;
  bool hung = false;
  bool inhibit[kSessions] = {};
  RingWatch ring_watch;

  // Egress measurement window, from the first cycle counted to the first cycle not counted
  uint64_t window_from = UINT64_MAX;
  uint64_t window_to = 0;
  uint64_t window_dropcopy = 0;
  bool egress_beat = false;

  // First cycle after the last reset in which each port's ingress tready was high
  uint64_t first_ready[kPorts] = {};
  void open_window(uint64_t cycles);

  // EPOCH differs after every reset: a base drawn from the seed plus the count of resets
  uint32_t epoch_base = 0;
  int resets = 0;
  uint32_t epoch_value() const { return (epoch_base + uint32_t(resets)) & 0xFFFFFF; }

  // Simulation control
  void tick();
  void run(uint64_t cycles);
  bool run_until(const std::function<bool()>& done, uint64_t timeout, const char* what);
  void reset(int cycles);
  void dut_reset_begin();
  void dut_reset_end(int cycles);
  void finish();
  // Probes the never-used counters and checks LANE_OPS and LANE_PAIRED against the model
  void check_lane_counters();

  // Register access
  std::shared_ptr<AxilMaster::Op> post_write(int port, uint32_t addr, uint32_t data);
  std::shared_ptr<AxilMaster::Op> post_read(int port, uint32_t addr);
  int write(int port, uint32_t addr, uint32_t data);
  uint32_t read(int port, uint32_t addr, int* resp = nullptr);
  bool table_write(int port, int table, uint32_t index, const uint32_t data[8]);
  // go_cycle and done_cycle bound the cycle the command reached the lane
  bool table_read(int port, int table, uint32_t index, uint32_t data[8], uint64_t* go_cycle = nullptr,
                  uint64_t* done_cycle = nullptr);

  // Traffic
  int send(int port, Msg m);
  int send_raw(int port, const std::vector<uint64_t>& beats, const Msg& intent);
  void send_price(int symbol, uint32_t price, bool gap = false);
  void send_px_heartbeat();
  void send_dropcopy(const DcRecord& record, uint64_t delay = 0);
  bool quiet() const;
  bool wait_quiet(uint64_t timeout);

 private:
  void drive_inputs();
  void sample_outputs();
  void exchange_step();
  void traffic_step();
  void exchange_on_egress(int session, const std::vector<uint64_t>& beats);
  void ring_watch_step();
  void ring_sync(uint64_t upto);
};

}  // namespace pl

// ============================================================================
// tests_upd.cpp : update, rollback, retrain and monitor tests
// ============================================================================
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <deque>
#include <functional>
#include <map>
#include <random>
#include <vector>

#include "Vpk_slice.h"
#include "ctrl.h"
#include "harness.h"
#include "pk_regs.h"
#include "tests.h"
#include "tlm.h"

namespace pk {

const std::vector<TestInfo>& upd_tests();

namespace {

constexpr uint32_t kAllRx         = (1u << kRxLanes) - 1;
constexpr uint32_t kAllTx         = (1u << kTxLanes) - 1;
constexpr uint32_t kEdcMask       = 3u << kDqLanes;
constexpr uint32_t kIrqAll        = 0x7FFu;
constexpr int      kTypeTrack     = 0;
constexpr int      kTypeRetrain   = 1;
constexpr int      kRetrainBound  = 1024;  // clocks from an alarm crossing
constexpr uint64_t kTrainClocks   = 420000;
constexpr uint64_t kTrainWatchdog = 1500000;

// ============================================================================
// Port watch
// ============================================================================
struct Request {
  int64_t rise      = -1;
  int64_t fall      = -1;  // first clock with the request low
  int64_t grant     = -1;  // first clock with request and acknowledge high
  int64_t last_cmd  = -1;  // controller's last command before the grant
  int     last_op   = 0;
  int64_t first_cmd = -1;  // and its first from the fall on
  int     type      = 0;

  bool done() const { return fall >= 0; }
  bool granted() const { return grant >= 0; }
  int  blocked() const {
    return (last_cmd >= 0 && first_cmd >= 0) ? static_cast<int>(first_cmd - last_cmd) : -1;
  }
  // Idle time of the controller before the request is not the window's
  int blocked_from_rise() const {
    return first_cmd >= 0 ? static_cast<int>(first_cmd - std::max(last_cmd, rise - 1)) : -1;
  }
};

struct CodeChange {
  int64_t  clock;
  uint32_t rx;
  uint32_t tx;
};

// Settle margin of one burst: first sampled interval less the lane's last
// AFE change
struct SettleStats {
  uint64_t bursts = 0;
  int64_t  least  = INT64_MAX;
  int64_t  at     = -1;
};

// Records the handshake, AFE changes and commands in every clock, and checks
// the in-flight rule for commands still in the command delay. The harness
// tracks a burst from the clock it reaches the DRAM port, so an AFE change
// between the issue clock and that clock is checked here.
class Watch {
 public:
  // Requests are kept in place, so a test may hold a pointer to one while the
  // clock runs on.
  explicit Watch(Harness& h) : h_(h) {
    requests.reserve(1 << 16);
    last_rx_.fill(-1000000);
    last_tx_.fill(-1000000);
    h.add_monitor([this] { step(); });
  }

  std::vector<Request>    requests;
  std::vector<CodeChange> changes;
  std::vector<int64_t>    stray_acks;    // acknowledge high outside a release tail
  std::vector<int64_t>    ctrl_refs;     // DFI clocks of controller REF
  std::vector<int64_t>    slice_refs;    // DRAM clocks of slice REF
  std::vector<int64_t>    rdtr;          // DRAM clocks of RDTR
  std::vector<int64_t>    dfi_commands;  // kept only while record_commands is set
  SettleStats             settle_rd, settle_rdtr, settle_wr;
  uint64_t                delayed_checks = 0;
  int                     ack_latency    = 4;
  bool                    record_commands = false;
  std::function<void(const Request&)> on_rise;

  int count(int type, int64_t from = 0) const {
    int n = 0;
    for (const auto& r : requests) n += (r.type == type && r.rise >= from) ? 1 : 0;
    return n;
  }
  const Request* last(int type) const {
    for (auto it = requests.rbegin(); it != requests.rend(); ++it) {
      if (it->type == type) return &*it;
    }
    return nullptr;
  }
  // Lanes whose RX codes changed in (from, to]
  uint32_t rx_changed(int64_t from, int64_t to) const {
    uint32_t lanes = 0;
    for (auto it = changes.rbegin(); it != changes.rend() && it->clock > from; ++it) {
      if (it->clock <= to) lanes |= it->rx;
    }
    return lanes;
  }

 private:
  struct Masks {
    uint32_t rx = 0;
    uint32_t tx = 0;
  };
  struct Pending {
    int      op;
    int64_t  due;  // last sampled interval
    std::array<int64_t, kRxLanes> first{};
    uint32_t lanes;
  };

  void step();
  void check_delayed(int op, int64_t clock);
  void settle_due(int64_t clock);

  Harness&                  h_;
  std::array<Masks, 64>     masks_{};
  std::array<int64_t, kRxLanes> last_rx_{};
  std::array<int64_t, kTxLanes> last_tx_{};
  std::deque<int64_t>       ctrl_ref_pending_;
  std::deque<Pending>       pending_;
  int64_t                   last_cmd_ = -1;
  int                       last_op_  = 0;
  bool                      req_q_    = false;
  bool                      ack_q_    = false;
  bool                      tail_     = false;
};

void Watch::step() {
  if (h_.in_reset()) {
    req_q_ = ack_q_ = tail_ = false;
    pending_.clear();
    return;
  }
  Vpk_slice&      top   = h_.dut();
  const int64_t   clock = static_cast<int64_t>(h_.now());
  const AfeCodes& codes = h_.codes();

  // AFE code changes
  Masks           mask;
  const AfeCodes* before = h_.codes_at(clock - 1);
  if (before) {
    for (int lane = 0; lane < kRxLanes; ++lane) {
      if (!codes.rx_equal(*before, lane)) {
        mask.rx |= 1u << lane;
        last_rx_[lane] = clock;
      }
    }
    for (int lane = 0; lane < kTxLanes; ++lane) {
      if (!codes.tx_equal(*before, lane)) {
        mask.tx |= 1u << lane;
        last_tx_[lane] = clock;
      }
    }
  }
  masks_[clock & 63] = mask;
  if (mask.rx || mask.tx) changes.push_back({clock, mask.rx, mask.tx});

  // Handshake
  const bool req = h_.phyupd_req();
  const bool ack = top.dfi_phyupd_ack;
  if (req && !req_q_ && requests.size() < requests.capacity()) {
    Request r;
    r.rise = clock;
    r.type = h_.phyupd_type();
    requests.push_back(r);
    if (on_rise) on_rise(requests.back());
  }
  if (req && ack && !requests.empty() && requests.back().grant < 0) {
    requests.back().grant    = clock;
    requests.back().last_cmd = last_cmd_;
    requests.back().last_op  = last_op_;
  }
  if (!req && req_q_ && !requests.empty()) {
    requests.back().fall = clock;
    tail_                = requests.back().granted() && ack_q_;
  }
  if (!ack) tail_ = false;
  if (!req && ack) {
    bool in_tail = tail_ && !requests.empty() && clock - requests.back().fall < ack_latency;
    if (!in_tail) stray_acks.push_back(clock);
  }
  req_q_ = req;
  ack_q_ = ack;

  // Controller commands
  if (top.dfi_cmd_valid && top.dfi_cmd_op != kOpNop && top.dfi_cmd_op != 7) {
    last_cmd_ = clock;
    last_op_  = top.dfi_cmd_op;
    if (record_commands) dfi_commands.push_back(clock);
    if (top.dfi_cmd_op == kOpRef) {
      ctrl_refs.push_back(clock);
      ctrl_ref_pending_.push_back(clock);
    }
    if (!requests.empty()) {
      Request& r = requests.back();
      if (r.done() && r.first_cmd < 0 && clock >= r.fall) r.first_cmd = clock;
    }
  }

  // DRAM command port
  const int delay = h_.timing().dfi_to_dram();
  while (!ctrl_ref_pending_.empty() && ctrl_ref_pending_.front() < clock - delay) {
    ctrl_ref_pending_.pop_front();
  }
  if (top.dram_cmd_valid) {
    int op = top.dram_cmd_op;
    if (op == kOpRef) {
      bool from_ctrl = !ctrl_ref_pending_.empty() && ctrl_ref_pending_.front() == clock - delay;
      if (from_ctrl) ctrl_ref_pending_.pop_front();
      else slice_refs.push_back(clock);
    }
    if (op == kOpRdtr) rdtr.push_back(clock);
    if (op == kOpRd || op == kOpRdtr || op == kOpWr || op == kOpWrtr) check_delayed(op, clock);
  }
  settle_due(clock);
}

void Watch::check_delayed(int op, int64_t clock) {
  const SliceTiming& timing = h_.timing();
  const int          rl     = h_.dram().rl();
  const int          wl     = h_.dram().wl();
  const int64_t      issue  = clock - timing.cmd_delay;  // entry to the command delay
  const AfeCodes&    codes  = h_.codes();
  uint32_t           rx = 0, tx = 0;
  int64_t            settle_from = INT64_MAX;

  if (op == kOpRd || op == kOpRdtr) {
    rx = kAllRx;
    Pending burst{op, 0, {}, kAllRx};
    for (int lane = 0; lane < kRxLanes; ++lane) {
      int64_t first = h_.channel().rx_sample_of(lane, 40 * (clock + rl), codes.rx_pi[lane]) / 40;
      int64_t last  = h_.channel().rx_sample_of(lane, 40 * (clock + rl) + 39, codes.rx_pi[lane]) / 40;
      burst.first[lane] = first;
      burst.due         = std::max(burst.due, last);
      settle_from       = std::min(settle_from, first - timing.settle + 1);
    }
    pending_.push_back(burst);
  } else {
    tx = kAllTx;
    if (op == kOpWr) rx = kEdcMask;
    int64_t word = clock + wl - 1;
    settle_from  = word - timing.settle + 1;
    Pending burst{op, word, {}, 0};
    for (int lane = 0; lane < kTxLanes; ++lane) burst.first[lane] = word;
    pending_.push_back(burst);
  }

  ++delayed_checks;
  int64_t from = std::max(std::min(issue + 1, settle_from), clock - 63);
  for (int64_t at = from; at < clock; ++at) {
    const Masks& m = masks_[at & 63];
    if ((m.rx & rx) || (m.tx & tx)) {
      static const char* names[] = {"NOP", "RD", "WR", "REF", "MRW", "RDTR", "WRTR", "7"};
      h_.fail("in-flight: AFE code changed in clock %lld (rx 0x%05x, tx 0x%04x) under the %s that "
              "entered the command delay in clock %lld and reached the DRAM port in %lld",
              static_cast<long long>(at), m.rx & rx, m.tx & tx, names[op & 7],
              static_cast<long long>(issue), static_cast<long long>(clock));
    }
  }
}

void Watch::settle_due(int64_t clock) {
  while (!pending_.empty() && pending_.front().due <= clock) {
    const Pending& burst = pending_.front();
    SettleStats&   stats = burst.op == kOpRd ? settle_rd
                           : burst.op == kOpRdtr ? settle_rdtr
                                                 : settle_wr;
    ++stats.bursts;
    int lanes = burst.op == kOpRd || burst.op == kOpRdtr ? kRxLanes : kTxLanes;
    for (int lane = 0; lane < lanes; ++lane) {
      int64_t changed = lanes == kRxLanes ? last_rx_[lane] : last_tx_[lane];
      if (changed > burst.first[lane]) continue;  // later changes are the harness's
      int64_t margin = burst.first[lane] - changed;
      if (margin < stats.least) {
        stats.least = margin;
        stats.at    = burst.first[lane];
      }
    }
    pending_.pop_front();
  }
}

// ============================================================================
// Monitor reference
// ============================================================================
// Two copies of the transaction-level monitor: one keeps the exact counters
// since the last MON_CLEAR, the other the windows since the last retrain,
// which clears them. The bucket phase is not tied to any port event, so a
// test that needs exact windows measures it first.
class MonitorRef {
 public:
  explicit MonitorRef(const tlm::MonitorConfig& config = tlm::MonitorConfig()) {
    configure(config);
  }

  void configure(const tlm::MonitorConfig& config) {
    config_ = config;
    exact_.configure(config);
    window_ = tlm::Monitor(config);
    window_.set_dead(dead_);
  }
  void set_dead(uint32_t mask) {
    dead_ = mask;
    window_.set_dead(mask);
    exact_.set_dead(mask);
  }
  void set_phase(int64_t phase) { phase_ = phase; }
  int64_t bucket() const { return int64_t(1) << config_.bucket_log2; }
  int64_t phase() const { return phase_; }

  // Clocks from the last bucket boundary at or before a clock
  int64_t into_bucket(int64_t clock) const {
    int64_t b = bucket();
    return ((clock - phase_) % b + b) % b;
  }

  void read_errors(const tlm::BurstDecode& want, int64_t clock) {
    for (int lane = 0; lane < kRxLanes; ++lane) {
      exact_.illegal(lane, want.illegal[lane], at(clock));
      window_.illegal(lane, want.illegal[lane], at(clock));
    }
    for (int group = 0; group < kGroups; ++group) {
      if (!want.crc_fail[group]) continue;
      exact_.crc_read_fail(group, at(clock));
      window_.crc_read_fail(group, at(clock));
    }
    note_crossing(clock);
  }
  void write_crc(int group, int64_t clock) {
    exact_.crc_write_fail(group, at(clock));
    window_.crc_write_fail(group, at(clock));
    note_crossing(clock);
  }
  void advance(int64_t clock) {
    window_.advance(at(clock));
    wanted_ = window_.retrain_wanted();
  }
  void clear_windows(int64_t clock) {
    window_.retrain_done(at(clock));
    wanted_   = false;
    crossing_ = -1;
  }
  void wait_for_traffic() { window_.wait_for_traffic(); }
  void traffic(int64_t clock) { window_.traffic(at(clock)); }
  void clear_counters() { exact_.clear_counters(); }

  const tlm::Monitor& exact() const { return exact_; }
  const tlm::Monitor& window() const { return window_; }
  int64_t crossing() const { return crossing_; }
  void    rearm() { crossing_ = -1; }

 private:
  static constexpr uint64_t kBase = uint64_t(1) << 40;
  uint64_t at(int64_t clock) const { return kBase + static_cast<uint64_t>(clock - phase_); }
  void note_crossing(int64_t clock) {
    bool wanted = window_.retrain_wanted();
    if (wanted && !wanted_ && crossing_ < 0) crossing_ = clock;
    wanted_ = wanted;
  }

  tlm::MonitorConfig config_;
  tlm::Monitor       exact_;
  tlm::Monitor       window_;
  uint32_t           dead_     = 0;
  int64_t            phase_    = 0;
  int64_t            crossing_ = -1;
  bool               wanted_   = false;
};

// ============================================================================
// Error injection
// ============================================================================
// Places planned pairs into controller reads and corrupts returned write CRC
// words through the channel, and checks each such burst against the codec
// model. Errors reach the monitor reference at the clock the controller sees
// the burst, or for a write CRC at the clock such a read would return.
class Injector {
 public:
  Injector(Harness& h, Watch& watch, MonitorRef& ref) : h_(h), watch_(watch), ref_(ref) {
    h.add_monitor([this] { step(); });
    h.ctrl().read_hook = [this](const ReadReturn& ret) { return read_hook(ret); };
  }

  std::function<bool(int64_t clock, uint32_t addr, PairPlan& plan)> read_plan;
  std::function<int(int64_t clock, uint32_t addr)>                  write_plan;  // EDC lane or -1
  uint32_t ignore_lanes = 0;  // data of these lanes and the error flag are not compared

  uint64_t reads_injected  = 0;
  uint64_t writes_injected = 0;
  uint64_t reads_compared  = 0;
  uint64_t injected_closed = 0;  // injected bursts that met a closed or unsettled eye
  uint64_t rechecked       = 0;  // reads the controller left unchecked, compared here

  // Nominal clock at which the slice sees errors of a command on the DRAM port
  int64_t read_event(int64_t dram_clock) const {
    return dram_clock - h_.timing().dfi_to_dram() + h_.ctrl().rdlat();
  }
  int64_t write_event(int64_t dram_clock) const {
    const SliceTiming& t = h_.timing();
    return read_event(dram_clock + t.wl + t.wcrcl - t.rl);
  }
  bool idle() const { return planned_.empty() && write_events_.empty(); }

 private:
  void step();
  bool read_hook(const ReadReturn& ret);
  bool settled_open(const ReadReturn& ret) const;

  Harness&                          h_;
  Watch&                            watch_;
  MonitorRef&                       ref_;
  std::mt19937_64                   rng_{0x5EED};
  std::map<int64_t, tlm::BurstDecode> planned_;       // DRAM clock of the RD
  std::multimap<int64_t, int>       write_events_;  // event clock, group
};

void Injector::step() {
  if (h_.in_reset()) return;
  Vpk_slice&    top   = h_.dut();
  const int64_t clock = static_cast<int64_t>(h_.now());

  if (top.dram_cmd_valid && top.dram_cmd_op == kOpRd && read_plan) {
    PairPlan plan;
    uint32_t addr = top.dram_cmd_addr;
    if (read_plan(clock, addr, plan) && !plan.pairs.empty()) {
      std::array<Symbols, kRxLanes> rx = tlm::read_symbols(h_.dram().read_memory(addr));
      plan.apply(rx);
      planned_[clock] = tlm::decode_burst(rx);
      h_.inject_pairs(40 * (clock + h_.timing().rl), plan);
      ++reads_injected;
    }
  }

  if (top.dram_cmd_valid && top.dram_cmd_op == kOpWr && write_plan) {
    uint32_t addr = top.dram_cmd_addr;
    int      lane = h_.ctrl().written(addr) ? write_plan(clock, addr) : -1;
    if (lane >= kDqLanes) {
      const LineCode& code  = LineCode::shared();
      int             group = lane - kDqLanes;
      const Burst&    data  = h_.ctrl().memory(addr);
      Symbols         edc   = tlm::encode_lane(code.edc_word(&data[kGroupDq * group]));
      int             pair  = static_cast<int>(rng_() % kPairs);
      int             value = code.pair_value(edc[2 * pair], edc[2 * pair + 1]);
      int             other = (value + 1 + static_cast<int>(rng_() % 7)) & 7;
      PairPlan        plan;
      plan.pairs[{lane, pair}] = {code.pair_first(other), code.pair_second(other)};
      const SliceTiming& t     = h_.timing();
      h_.inject_pairs(40 * (clock + t.wl + t.wcrcl), plan);
      write_events_.emplace(write_event(clock), group);
      ++writes_injected;
    }
  }

  while (!write_events_.empty() && write_events_.begin()->first <= clock) {
    ref_.write_crc(write_events_.begin()->second, clock);
    write_events_.erase(write_events_.begin());
  }
  while (!planned_.empty() && planned_.begin()->first < clock - 200) {
    h_.fail("inject: injected RD of DRAM clock %lld never returned",
            static_cast<long long>(planned_.begin()->first));
    planned_.erase(planned_.begin());
  }
}

// The controller judges the settle time by the channel's state when the burst
// returns, so a read sampled just before a swap counts as unsettled. Such a
// read is judged here from the AFE codes and changes of its own interval.
bool Injector::settled_open(const ReadReturn& ret) const {
  int64_t         interval = ret.dram_clock + h_.timing().rl;
  const AfeCodes* codes    = h_.codes_at(interval);
  if (!codes) return false;
  uint32_t unsettled = watch_.rx_changed(interval - h_.timing().settle, interval + 1);
  for (int lane = 0; lane < kRxLanes; ++lane) {
    if (((h_.eye_mask() | ignore_lanes) >> lane) & 1u) continue;
    if (((unsettled >> lane) & 1u) || !h_.rx_open(lane, *codes)) return false;
  }
  return true;
}

bool Injector::read_hook(const ReadReturn& given) {
  ReadReturn ret = given;
  if (!ret.eye_open && ret.known && settled_open(ret)) {
    ret.eye_open = true;
    ++rechecked;
    if (!ignore_lanes && planned_.find(ret.dram_clock) == planned_.end()) {
      for (int lane = 0; lane < kDqLanes; ++lane) {
        h_.check(ret.data[lane] == ret.expected[lane],
                 "read of 0x%x (RD at %lld) lane %d data 0x%015llx, written 0x%015llx", ret.addr,
                 static_cast<long long>(ret.issue), lane,
                 static_cast<unsigned long long>(ret.data[lane]),
                 static_cast<unsigned long long>(ret.expected[lane]));
      }
      h_.check(!ret.err, "dfi_rddata_err on a clean read of 0x%x (RD at %lld)", ret.addr,
               static_cast<long long>(ret.issue));
      return true;
    }
  }
  auto it = planned_.find(ret.dram_clock);
  if (it == planned_.end()) {
    if (!ignore_lanes) return false;
    if (!ret.known || !ret.eye_open) return true;
    ++reads_compared;
    for (int lane = 0; lane < kDqLanes; ++lane) {
      if ((ignore_lanes >> lane) & 1u) continue;
      h_.check(ret.data[lane] == ret.expected[lane],
               "read of 0x%x (RD at %lld) lane %d data 0x%015llx, written 0x%015llx", ret.addr,
               static_cast<long long>(ret.issue), lane,
               static_cast<unsigned long long>(ret.data[lane]),
               static_cast<unsigned long long>(ret.expected[lane]));
    }
    return true;
  }

  const tlm::BurstDecode& want = it->second;
  if (!ret.eye_open) ++injected_closed;
  if (ret.eye_open) {
    ++reads_compared;
    for (int lane = 0; lane < kDqLanes; ++lane) {
      if ((ignore_lanes >> lane) & 1u) continue;
      h_.check(ret.data[lane] == want.data[lane],
               "injected read of 0x%x (RD at %lld) lane %d data 0x%015llx, codec model 0x%015llx",
               ret.addr, static_cast<long long>(ret.issue), lane,
               static_cast<unsigned long long>(ret.data[lane]),
               static_cast<unsigned long long>(want.data[lane]));
    }
    if (!ignore_lanes) {
      h_.check(ret.err == want.error, "injected read of 0x%x (RD at %lld) dfi_rddata_err %d, model %d",
               ret.addr, static_cast<long long>(ret.issue), ret.err, want.error);
    }
  }
  ref_.read_errors(want, ret.clock);
  planned_.erase(it);
  return true;
}

// ============================================================================
// Bench
// ============================================================================
struct Bench {
  explicit Bench(const TestArgs& args)
      : h(HarnessConfig::seeded(args.seed)),
        watch(h),
        inject(h, watch, ref),
        rng(args.seed * 7919 + 11) {}

  Harness         h;
  Watch           watch;
  MonitorRef      ref;
  Injector        inject;
  std::mt19937_64 rng;

  Apb&        apb() { return h.apb(); }
  Controller& ctrl() { return h.ctrl(); }
  int64_t     now() const { return static_cast<int64_t>(h.now()); }
};

// Reset, timing and a restore at the channel's centres
void bring_up(Bench& b, bool tracking = false) {
  b.h.reset();
  b.h.program_timing();
  if (!tracking) b.h.disable_tracking();
  b.h.restore_analytic();
  b.apb().wr(PK_REG_IRQ_ENABLE, kIrqAll);
}

void set_phyupd(Bench& b, int timeout, int deadline, int ack_latency) {
  b.apb().wr(PK_REG_PHYUPD, PK_PHYUPD(timeout, deadline, ack_latency));
  b.ctrl().config().resp_timeout = timeout;
  b.ctrl().config().ack_latency  = ack_latency;
  b.watch.ack_latency            = ack_latency;
}

void set_phyupd_time(Bench& b, int backoff, int min_interval) {
  b.apb().wr(PK_REG_PHYUPD_TIME, PK_PHYUPD_TIME(backoff, min_interval));
}

void set_monitor(Bench& b, int bucket_log2, uint32_t lane_level, uint32_t slice_level,
                 bool alarm_en = true) {
  b.apb().wr(PK_REG_MON_CFG, PK_MON_CFG(bucket_log2, alarm_en ? 1 : 0));
  b.apb().wr(PK_REG_LANE_ALARM, lane_level);
  b.apb().wr(PK_REG_SLICE_ALARM, slice_level);
  tlm::MonitorConfig config;
  config.bucket_log2 = bucket_log2;
  config.alarm_en    = alarm_en;
  config.lane_level  = lane_level;
  config.slice_level = slice_level;
  b.ref.configure(config);
}

uint32_t irq_status(Bench& b) { return b.apb().rd(PK_REG_IRQ_STATUS); }
void     clear_irq(Bench& b, uint32_t bits = 0xFFFFFFFFu) { b.apb().wr(PK_REG_IRQ_STATUS, bits); }
int      retrain_state(Bench& b) {
  return static_cast<int>((b.apb().rd(PK_REG_STATUS) >> PK_STATUS_RETRAIN_LSB) & 3u);
}

// Waits for a request of the type that rises after `from`
const Request* wait_rise(Bench& b, int type, int64_t from, uint64_t limit) {
  auto found = [&]() -> const Request* {
    for (auto it = b.watch.requests.rbegin(); it != b.watch.requests.rend(); ++it) {
      if (it->rise < from) break;
      if (it->type == type) return &*it;
    }
    return nullptr;
  };
  b.h.run_until([&] { return found() != nullptr; }, limit);
  return found();
}

// Runs a granted retrain to its end, then takes the new latencies
bool finish_retrain(Bench& b, const char* test, uint64_t limit = 400000) {
  const Request* r = b.watch.last(kTypeRetrain);
  if (!b.h.check(r != nullptr, "%s: no retrain request to finish", test)) return false;
  size_t index = static_cast<size_t>(r - b.watch.requests.data());
  bool   done  = b.h.run_until([&] { return b.watch.requests[index].done(); }, limit);
  if (!b.h.check(done, "%s: retrain from clock %lld not finished within %llu clocks", test,
                 static_cast<long long>(b.watch.requests[index].rise),
                 static_cast<unsigned long long>(limit))) {
    return false;
  }
  const Request& req = b.watch.requests[index];
  b.h.check(req.granted(), "%s: retrain request of clock %lld fell without a grant", test,
            static_cast<long long>(req.rise));
  b.ref.clear_windows(req.fall);
  b.h.note("%s: retrain granted at %lld, request fell at %lld (%lld clocks)", test,
           static_cast<long long>(req.grant), static_cast<long long>(req.fall),
           static_cast<long long>(req.fall - req.grant));
  b.h.read_latency();
  return req.granted();
}

// No request of the type rose in [from, now)
void check_no_request(Bench& b, int type, int64_t from, const char* test, const char* when) {
  for (const auto& r : b.watch.requests) {
    if (r.type == type && r.rise >= from) {
      b.h.fail("%s: request of type %d at clock %lld %s", test, type,
               static_cast<long long>(r.rise), when);
    }
  }
}

// Last controller REF issued after a clock, or -1
int64_t ref_after(const Bench& b, int64_t clock) {
  for (auto it = b.watch.ctrl_refs.rbegin(); it != b.watch.ctrl_refs.rend(); ++it) {
    if (*it <= clock) break;
    if (std::next(it) == b.watch.ctrl_refs.rend() || *std::next(it) <= clock) return *it;
  }
  return -1;
}

// Runs until the first controller refresh gap after a clock has ended
bool wait_gap_end(Bench& b, int64_t after, uint64_t limit) {
  const int trfc = b.h.timing().trfc;
  return b.h.run_until(
      [&] {
        int64_t ref = ref_after(b, after);
        return ref >= 0 && b.now() > ref + trfc;
      },
      limit);
}

// ============================================================================
// Lane settings
// ============================================================================
uint32_t rx_word(const LaneRestore& s) { return PK_LN_RX(s.read_phase, s.upper, s.lower); }

bool lane_open(Bench& b, int lane, const LaneRestore& s) {
  Channel& ch = b.h.channel();
  if (!ch.rx_open(lane, s.read_phase, b.h.timing().rl, b.h.restored_gate(), s.upper, s.lower)) {
    return false;
  }
  return lane >= kTxLanes || ch.tx_open(lane, s.write_phase);
}

// A setting near the restored centre at which the eye is still open
LaneRestore open_setting(Bench& b, int lane, int phase_steps, int codes) {
  const LaneRestore& centre = b.h.restored()[lane];
  for (int attempt = 0; attempt < 40; ++attempt) {
    int         scale = attempt < 20 ? 1 : 2;
    LaneRestore s     = centre;
    auto draw = [&](int span) {
      span = std::max(0, span / scale);
      return static_cast<int>(b.rng() % static_cast<uint64_t>(2 * span + 1)) - span;
    };
    s.read_phase += draw(phase_steps);
    s.upper += draw(codes);
    s.lower += draw(codes);
    if (lane < kTxLanes) s.write_phase += draw(phase_steps);
    if (lane_open(b, lane, s)) return s;
  }
  return centre;
}

void apply_codes(AfeCodes& codes, int lane, const LaneRestore& s) {
  codes.rx_pi[lane] = static_cast<uint8_t>(s.read_phase & 63);
  codes.upper[lane] = static_cast<uint8_t>(s.upper);
  codes.lower[lane] = static_cast<uint8_t>(s.lower);
  if (lane < kTxLanes) codes.tx_pi[lane] = static_cast<uint8_t>(s.write_phase & 63);
}

void write_shadow(Bench& b, int lane, const LaneRestore& s) {
  b.apb().lane_wr(lane, PK_LN_SHADOW_RX, rx_word(s));
  if (lane < kTxLanes) b.apb().lane_wr(lane, PK_LN_SHADOW_TX, static_cast<uint32_t>(s.write_phase));
}

// Live, shadow and previous registers of one lane
void check_lane_regs(Bench& b, int lane, const LaneRestore& live, const LaneRestore* shadow,
                     const LaneRestore* previous, const char* test) {
  Apb&     apb  = b.apb();
  uint32_t word = apb.lane_rd(lane, PK_LN_LIVE_RX);
  b.h.check(word == rx_word(live), "%s: lane %d LIVE_RX 0x%08x, expected 0x%08x", test, lane, word,
            rx_word(live));
  if (lane < kTxLanes) {
    uint32_t tx = PK_LN_TX_PHASE(apb.lane_rd(lane, PK_LN_LIVE_TX));
    b.h.check(tx == static_cast<uint32_t>(live.write_phase), "%s: lane %d LIVE_TX %u, expected %d",
              test, lane, tx, live.write_phase);
  }
  if (shadow) {
    word = apb.lane_rd(lane, PK_LN_SHADOW_RX);
    b.h.check(word == rx_word(*shadow), "%s: lane %d SHADOW_RX 0x%08x, expected 0x%08x", test, lane,
              word, rx_word(*shadow));
    if (lane < kTxLanes) {
      uint32_t tx = PK_LN_TX_PHASE(apb.lane_rd(lane, PK_LN_SHADOW_TX));
      b.h.check(tx == static_cast<uint32_t>(shadow->write_phase),
                "%s: lane %d SHADOW_TX %u, expected %d", test, lane, tx, shadow->write_phase);
    }
  }
  if (previous) {
    word = apb.lane_rd(lane, PK_LN_PREV_RX);
    b.h.check(word == rx_word(*previous), "%s: lane %d PREV_RX 0x%08x, expected 0x%08x", test, lane,
              word, rx_word(*previous));
    if (lane < kTxLanes) {
      uint32_t tx = PK_LN_TX_PHASE(apb.lane_rd(lane, PK_LN_PREV_TX));
      b.h.check(tx == static_cast<uint32_t>(previous->write_phase),
                "%s: lane %d PREV_TX %u, expected %d", test, lane, tx, previous->write_phase);
    }
  }
}

// Exact counters all zero
void check_clean_link(Bench& b, const char* test) {
  Apb& apb = b.apb();
  for (uint16_t reg : {PK_REG_CRC_RD0, PK_REG_CRC_RD1, PK_REG_CRC_WR0, PK_REG_CRC_WR1}) {
    uint32_t value = apb.rd(reg);
    b.h.check(value == 0, "%s: CRC counter 0x%03x reads %u, expected 0", test, reg, value);
  }
  for (int lane = 0; lane < kRxLanes; ++lane) {
    uint32_t value = apb.lane_rd(lane, PK_LN_ILLEGAL);
    b.h.check(value == 0, "%s: lane %d ILLEGAL reads %u, expected 0", test, lane, value);
  }
}

void report_traffic(Bench& b, const char* test) {
  Controller& ctrl = b.ctrl();
  double occupancy = ctrl.owned_clocks() ? double(ctrl.busy_clocks()) / double(ctrl.owned_clocks()) : 0;
  b.h.note("%s: %llu RD, %llu WR, %llu REF, %llu reads checked, %llu unchecked, occupancy %.2f",
           test, static_cast<unsigned long long>(ctrl.reads()),
           static_cast<unsigned long long>(ctrl.writes()),
           static_cast<unsigned long long>(ctrl.refreshes()),
           static_cast<unsigned long long>(ctrl.reads_checked()),
           static_cast<unsigned long long>(ctrl.reads_unchecked()), occupancy);
  b.h.note("%s: %llu bursts watched, %llu delayed-command checks, %zu requests, %llu swaps, "
           "%llu withdrawals",
           test, static_cast<unsigned long long>(b.h.invariant_bursts()),
           static_cast<unsigned long long>(b.watch.delayed_checks), b.watch.requests.size(),
           static_cast<unsigned long long>(b.h.update_swaps()),
           static_cast<unsigned long long>(b.h.update_timeouts()));
}

// Random traffic with its first writes in place. The controller picks a read
// only from written addresses of its own range, so it begins before any
// directed write outside that range.
void start_traffic(Bench& b) {
  b.ctrl().config().traffic = true;
  b.h.run_until([&] { return b.ctrl().writes() >= 32; }, 2000);
}

// Closing checks of an update test, after the traffic has drained
int close_update(Bench& b, const char* test, uint64_t min_reads) {
  Controller& ctrl = b.ctrl();
  b.h.check(b.watch.stray_acks.empty(), "%s: %zu stray acknowledges, expected none", test,
            b.watch.stray_acks.size());
  b.h.check(ctrl.reads_checked() > min_reads && ctrl.reads_unchecked() == 0,
            "%s: %llu reads checked and %llu unchecked, expected more than %llu and none", test,
            static_cast<unsigned long long>(ctrl.reads_checked()),
            static_cast<unsigned long long>(ctrl.reads_unchecked()),
            static_cast<unsigned long long>(min_reads));
  check_clean_link(b, test);
  report_traffic(b, test);
  b.h.finish();
  return b.h.errors();
}

// A swap made with TRACK.ENABLE clear, or without the tracker, makes no verify
// due, so an UPDATE_REQ written straight after it is served once MIN_INTERVAL
// and the quiet interval have passed, with no refresh gap in between.
void check_no_verify_hold(Bench& b, int lane, int min_interval, const char* test) {
  const int trfc = b.h.timing().trfc, trefi = b.h.timing().trefi;
  b.h.run_until(
      [&] {
        int64_t since = b.watch.ctrl_refs.empty() ? 0 : b.now() - b.watch.ctrl_refs.back();
        return since > trfc + 20 && since < trefi - 400 && !b.h.phyupd_req();
      },
      static_cast<uint64_t>(2 * trefi));

  // Two swaps in a row, the second asked for as soon as the first has ended
  int64_t fall = -1;
  for (int round = 0; round < 2; ++round) {
    LaneRestore next   = open_setting(b, (lane + 3 * round) % kRxLanes, 8, 4);
    AfeCodes    expect = b.h.codes();
    apply_codes(expect, (lane + 3 * round) % kRxLanes, next);
    b.h.expect_swap(expect);
    size_t index = b.watch.requests.size();
    write_shadow(b, (lane + 3 * round) % kRxLanes, next);
    b.apb().wr(PK_REG_CTRL, PK_CTRL_UPDATE_REQ);
    bool ended = b.h.run_until(
        [&] { return b.watch.requests.size() > index && b.watch.requests[index].done(); },
        static_cast<uint64_t>(min_interval + 2000));
    if (!b.h.check(ended, "%s: UPDATE_REQ %d of the pair not served", test, round)) return;
    const Request& r = b.watch.requests[index];
    b.h.check(r.granted() && b.h.codes() == expect, "%s: override %d of the pair not swapped in",
              test, round);
    if (round == 0) {
      fall = r.fall;
      continue;
    }
    bool gap = false;
    for (int64_t ref : b.watch.ctrl_refs) gap = gap || (ref >= fall && ref < r.rise);
    b.h.note("%s: UPDATE_REQ straight after the swap ending %lld, request %lld clocks later, "
             "MIN_INTERVAL %d",
             test, static_cast<long long>(fall), static_cast<long long>(r.rise - fall),
             min_interval);
    b.h.check(!gap, "%s: a REF fell between the two swaps, so the verify rule was not exercised",
              test);
    b.h.check(r.rise - fall >= min_interval && r.rise - fall <= min_interval + 24,
              "%s: second request %lld clocks after the first swap, expected MIN_INTERVAL %d plus "
              "the UPDATE_REQ write",
              test, static_cast<long long>(r.rise - fall), min_interval);
  }
}

// ============================================================================
// Injection plans
// ============================================================================
PairPlan illegal_pair(Bench& b, int lane) {
  const LineCode& code = LineCode::shared();
  PairPlan        plan;
  int             pair = static_cast<int>(b.rng() % kPairs);
  plan.pairs[{lane, pair}] = {code.illegal_first(), code.illegal_second()};
  return plan;
}

// Measures the crossing to the retrain request
int64_t measure_retrain(Bench& b, int64_t crossing, const char* test, const char* what) {
  const Request* r = wait_rise(b, kTypeRetrain, crossing - 64, kRetrainBound + 200);
  if (!b.h.check(r != nullptr, "%s: %s: no retrain request within %d clocks of the crossing at %lld",
                 test, what, kRetrainBound + 200, static_cast<long long>(crossing))) {
    return -1;
  }
  int64_t clocks = r->rise - crossing;
  b.h.note("%s: %s: crossing at %lld, retrain request at %lld, %lld clocks", test, what,
           static_cast<long long>(crossing), static_cast<long long>(r->rise),
           static_cast<long long>(clocks));
  b.h.check(clocks >= 0 && clocks <= kRetrainBound,
            "%s: %s: retrain request %lld clocks after the crossing, at most %d", test, what,
            static_cast<long long>(clocks), kRetrainBound);
  return clocks;
}

// Window registers against the reference, after every injected burst is in
void check_windows(Bench& b, const char* test) {
  b.h.run_until([&] { return b.inject.idle(); }, 400);
  for (int lane = 0; lane < kRxLanes; ++lane) {
    uint32_t window = b.apb().lane_rd(lane, PK_LN_WINDOW) & 0xFFFFu;
    b.ref.advance(b.now() - 1);
    b.h.check(window == b.ref.window().lane_window(lane), "%s: lane %d WINDOW %u, reference %u",
              test, lane, window, b.ref.window().lane_window(lane));
  }
  uint32_t slice = b.apb().rd(PK_REG_SLICE_WINDOW) & 0xFFFFu;
  b.ref.advance(b.now() - 1);
  b.h.check(slice == b.ref.window().slice_window(), "%s: SLICE_WINDOW %u, reference %u", test, slice,
            b.ref.window().slice_window());
  uint32_t alarms = b.apb().rd(PK_REG_ALARMS);
  b.ref.advance(b.now() - 1);
  b.h.check(alarms == b.ref.window().alarms(), "%s: ALARMS 0x%05x, reference 0x%05x", test, alarms,
            b.ref.window().alarms());
}

void check_exact(Bench& b, const char* test) {
  b.h.run_until([&] { return b.inject.idle(); }, 400);
  const tlm::Monitor& model = b.ref.exact();
  for (int lane = 0; lane < kRxLanes; ++lane) {
    uint32_t value = b.apb().lane_rd(lane, PK_LN_ILLEGAL);
    b.h.check(value == model.illegal_count(lane), "%s: lane %d ILLEGAL %u, reference %u", test, lane,
              value, model.illegal_count(lane));
  }
  const uint16_t rd[] = {PK_REG_CRC_RD0, PK_REG_CRC_RD1};
  const uint16_t wr[] = {PK_REG_CRC_WR0, PK_REG_CRC_WR1};
  for (int group = 0; group < kGroups; ++group) {
    uint32_t reads  = b.apb().rd(rd[group]);
    uint32_t writes = b.apb().rd(wr[group]);
    b.h.check(reads == model.crc_read(group), "%s: CRC_RD%d %u, reference %u", test, group, reads,
              model.crc_read(group));
    b.h.check(writes == model.crc_write(group), "%s: CRC_WR%d %u, reference %u", test, group,
              writes, model.crc_write(group));
  }
}

// ============================================================================
// Monitor helpers
// ============================================================================
// Injects one illegal pair on `lane` in each of the next `count` controller
// reads and waits until they have returned
bool inject_errors(Bench& b, int lane, int count, const char* test) {
  int left           = count;
  b.inject.read_plan = [&b, &left, lane](int64_t, uint32_t, PairPlan& plan) {
    if (left <= 0) return false;
    plan = illegal_pair(b, lane);
    --left;
    return true;
  };
  bool done = b.h.run_until([&] { return left <= 0 && b.inject.idle(); }, 20000);
  b.inject.read_plan = nullptr;
  return b.h.check(done, "%s: %d errors on lane %d not injected", test, count, lane);
}

// Rotates illegal pairs over the lanes, one a read, until the reference
// crosses an alarm level, and returns the crossing clock or -1
int64_t cross_alarm(Bench& b, const std::vector<int>& lanes, const char* test,
                    uint64_t limit = 20000) {
  b.ref.rearm();
  size_t next        = 0;
  b.inject.read_plan = [&b, &lanes, &next](int64_t, uint32_t, PairPlan& plan) {
    if (b.ref.crossing() >= 0) return false;
    plan = illegal_pair(b, lanes[next++ % lanes.size()]);
    return true;
  };
  bool crossed       = b.h.run_until([&] { return b.ref.crossing() >= 0; }, limit);
  b.inject.read_plan = nullptr;
  b.h.check(crossed, "%s: alarm level not crossed by the reference within %llu clocks", test,
            static_cast<unsigned long long>(limit));
  return b.ref.crossing();
}

// A window register read at least a few clocks from a bucket boundary, with
// the reference moved to the clock of the access
uint32_t read_window_reg(Bench& b, uint16_t addr) {
  const int64_t bucket = b.ref.bucket();
  b.h.run_until(
      [&] {
        int64_t into = b.ref.into_bucket(b.now());
        return into >= 4 && into <= bucket - 6;
      },
      static_cast<uint64_t>(bucket));
  uint32_t value = b.apb().rd(addr);
  b.ref.advance(b.now() - 1);
  return value;
}

void check_windows_exact(Bench& b, const char* test) {
  b.h.run_until([&] { return b.inject.idle(); }, 400);
  for (int lane = 0; lane < kRxLanes; ++lane) {
    uint32_t window = read_window_reg(b, PK_LANE_BASE(lane) + PK_LN_WINDOW) & 0xFFFFu;
    b.h.check(window == b.ref.window().lane_window(lane), "%s: lane %d WINDOW %u, reference %u",
              test, lane, window, b.ref.window().lane_window(lane));
  }
  uint32_t slice = read_window_reg(b, PK_REG_SLICE_WINDOW) & 0xFFFFu;
  b.h.check(slice == b.ref.window().slice_window(), "%s: SLICE_WINDOW %u, reference %u", test, slice,
            b.ref.window().slice_window());
  uint32_t alarms = read_window_reg(b, PK_REG_ALARMS);
  b.h.check(alarms == b.ref.window().alarms(), "%s: ALARMS 0x%05x, reference 0x%05x", test, alarms,
            b.ref.window().alarms());
}

// The bucket phase, from the clock at which one pair leaves a lane's window.
// The pair must stay counted for 15 to 16 buckets.
bool calibrate_phase(Bench& b, int lane, const char* test) {
  const int64_t bucket = b.ref.bucket();
  int64_t       event  = -1;
  b.inject.read_plan   = [&](int64_t clock, uint32_t, PairPlan& plan) {
    if (event >= 0) return false;
    event = b.inject.read_event(clock);
    plan  = illegal_pair(b, lane);
    return true;
  };
  b.h.run_until([&] { return event >= 0 && b.inject.idle(); }, 2000);
  b.inject.read_plan = nullptr;
  if (!b.h.check(event >= 0, "%s: calibration pair not injected", test)) return false;
  uint32_t seen = b.apb().lane_rd(lane, PK_LN_WINDOW) & 0xFFFFu;
  b.h.check(seen == 1, "%s: lane %d WINDOW %u after one pair", test, lane, seen);

  b.h.run_until([&] { return b.now() >= event + 15 * bucket - 16; }, static_cast<uint64_t>(17 * bucket));
  int64_t last_one = -1, drop = -1;
  while (b.now() < event + 16 * bucket + 32) {
    uint32_t value = b.apb().lane_rd(lane, PK_LN_WINDOW) & 0xFFFFu;
    if (value == 0) {
      drop = b.now() - 1;
      break;
    }
    last_one = b.now() - 1;
  }
  if (!b.h.check(drop >= 0, "%s: pair of clock %lld still in the window %lld clocks later", test,
                 static_cast<long long>(event), static_cast<long long>(b.now() - event))) {
    return false;
  }
  b.h.note("%s: bucket %lld clocks, pair of clock %lld counted until %lld, gone at %lld (%.2f "
           "buckets)",
           test, static_cast<long long>(bucket), static_cast<long long>(event),
           static_cast<long long>(last_one), static_cast<long long>(drop),
           double(drop - event) / double(bucket));
  b.h.check(drop - event >= 15 * bucket - 8 && drop - event <= 16 * bucket + 8,
            "%s: pair counted for %lld clocks, window of 16 buckets with the one in progress is "
            "15 to 16 buckets",
            test, static_cast<long long>(drop - event));
  b.ref.set_phase(drop % bucket);
  b.ref.clear_windows(b.now());
  return true;
}

// Random illegal pairs, bubbles and EDC changes on reads, and corrupted write
// CRC words, each placed away from bucket boundaries
void random_errors(Bench& b, int64_t clocks, double read_share, double write_share) {
  const int64_t  bucket = b.ref.bucket();
  const int64_t  margin = std::min<int64_t>(24, bucket / 3);
  const LineCode& code  = LineCode::shared();
  auto away = [&b, bucket, margin](int64_t event) {
    int64_t into = b.ref.into_bucket(event);
    return into >= margin && into <= bucket - margin;
  };
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  b.inject.read_plan = [&](int64_t clock, uint32_t addr, PairPlan& plan) {
    if (unit(b.rng) >= read_share || !away(b.inject.read_event(clock))) return false;
    std::array<Symbols, kRxLanes> clean = tlm::read_symbols(b.h.dram().read_memory(addr));
    int count = 1 + static_cast<int>(b.rng() % 3);
    for (int n = 0; n < count; ++n) {
      int kind = static_cast<int>(b.rng() % 4);
      int lane = kind < 2 ? static_cast<int>(b.rng() % kDqLanes)
                          : kDqLanes + static_cast<int>(b.rng() % kEdcLanes);
      int     pair  = static_cast<int>(b.rng() % kPairs);
      uint8_t first = code.illegal_first(), second = code.illegal_second();
      if (kind == 1) {
        first  = kSymBubble;
        second = static_cast<uint8_t>(b.rng() & 3);
      } else if (kind == 3) {
        int value = code.pair_value(clean[lane][2 * pair], clean[lane][2 * pair + 1]);
        int other = (value + 1 + static_cast<int>(b.rng() % 7)) & 7;
        first     = code.pair_first(other);
        second    = code.pair_second(other);
      }
      plan.pairs[{lane, pair}] = {first, second};
    }
    return true;
  };
  b.inject.write_plan = [&](int64_t clock, uint32_t) {
    if (unit(b.rng) >= write_share || !away(b.inject.write_event(clock))) return -1;
    return kDqLanes + static_cast<int>(b.rng() % kEdcLanes);
  };
  b.h.run(static_cast<uint64_t>(clocks));
  b.inject.read_plan  = nullptr;
  b.inject.write_plan = nullptr;
}

// MON_CLEAR, with the first read after it checked on the lane that counted most
void mon_clear(Bench& b, const char* test) {
  int lane = 0;
  for (int l = 1; l < kRxLanes; ++l) {
    if (b.ref.exact().illegal_count(l) > b.ref.exact().illegal_count(lane)) lane = l;
  }
  uint32_t before = b.ref.exact().illegal_count(lane);
  b.apb().wr(PK_REG_CTRL, PK_CTRL_MON_CLEAR);
  b.ref.clear_counters();
  // The clear takes effect within 4 clocks of its write (interface 5.5)
  b.h.run(4);
  uint32_t first = b.apb().lane_rd(lane, PK_LN_ILLEGAL);
  b.h.check(first == 0, "%s: lane %d ILLEGAL reads %u in the first access 4 clocks after "
            "MON_CLEAR (%u before it)", test, lane, first, before);
  b.h.run(8);
}

// ============================================================================
// update_cost
// ============================================================================
// Overrides swapped in by UPDATE_REQ, one per refresh interval, because no
// request may follow a swap until its verify gap has ended.
int run_update_cost(const TestArgs& args, int rl, int updates, const char* test) {
  Bench b(args);
  SliceTiming& timing = b.h.timing();
  timing.rl           = rl;
  timing.trefi        = 256;
  bring_up(b);
  set_phyupd_time(b, 1024, 64);
  Controller& ctrl = b.ctrl();
  start_traffic(b);

  // Old bursts outside the random range, one read queued at every request so
  // the controller has a command waiting when the window ends
  const uint32_t kOld = 0x100000u;
  for (uint32_t i = 0; i < 16; ++i) ctrl.write(kOld + 64u * i, ctrl.random_burst());
  ctrl.drain();
  uint32_t next_old = 0;
  b.watch.on_rise   = [&](const Request&) { ctrl.read(kOld + 64u * (next_old++ % 16)); };
  b.h.run(400);

  std::array<LaneRestore, kRxLanes> live = b.h.restored();
  int64_t last_swap = b.now();
  int     done      = 0;
  for (int update = 0; update < updates; ++update) {
    if (!wait_gap_end(b, last_swap, 4 * static_cast<uint64_t>(timing.trefi))) {
      b.h.fail("%s: no refresh gap after the swap of clock %lld", test,
               static_cast<long long>(last_swap));
      break;
    }

    // New settings on a few lanes, on every lane now and then
    AfeCodes         expect = b.h.codes();
    std::vector<int> lanes;
    int              count = update % 50 == 49 ? kRxLanes : 1 + static_cast<int>(b.rng() % 4);
    while (static_cast<int>(lanes.size()) < count) {
      int lane = count == kRxLanes ? static_cast<int>(lanes.size())
                                   : static_cast<int>(b.rng() % kRxLanes);
      if (std::find(lanes.begin(), lanes.end(), lane) == lanes.end()) lanes.push_back(lane);
    }
    std::array<LaneRestore, kRxLanes> next = live;
    for (int lane : lanes) {
      next[lane] = open_setting(b, lane, 8, 4);
      write_shadow(b, lane, next[lane]);
      apply_codes(expect, lane, next[lane]);
    }
    b.h.expect_swap(expect);

    size_t index = b.watch.requests.size();
    b.apb().wr(PK_REG_CTRL, PK_CTRL_UPDATE_REQ);
    bool ended = b.h.run_until(
        [&] { return b.watch.requests.size() > index && b.watch.requests[index].done(); }, 4000);
    if (!ended) {
      b.h.fail("%s: update %d not requested and ended within 4000 clocks", test, update);
      break;
    }
    const Request& r = b.watch.requests[index];
    b.h.check(r.type == kTypeTrack && r.granted(), "%s: update %d request type %d granted %d", test,
              update, r.type, r.granted());
    b.h.check(b.h.codes() == expect, "%s: AFE codes after update %d differ from the overrides",
              test, update);
    if (update % 100 == 0) {
      for (int lane : lanes) check_lane_regs(b, lane, next[lane], &next[lane], &live[lane], test);
    }
    live      = next;
    last_swap = r.fall;
    ++done;
  }
  b.h.run(2 * timing.trefi);
  ctrl.drain();

  // Blocked traffic per window, counted from the request where the
  // controller had been idle before it
  int    worst = -1, worst_raw = -1, windows = 0, idle_before = 0;
  double total = 0;
  for (const auto& r : b.watch.requests) {
    if (r.type != kTypeTrack || !r.granted()) continue;
    int blocked = r.blocked_from_rise();
    b.h.check(blocked >= 0 && blocked <= 32,
              "%s: window of %lld (grant %lld, fall %lld) blocked traffic for %d clocks (last "
              "command %lld, first %lld), at most 32",
              test, static_cast<long long>(r.rise), static_cast<long long>(r.grant),
              static_cast<long long>(r.fall), blocked, static_cast<long long>(r.last_cmd),
              static_cast<long long>(r.first_cmd));
    worst     = std::max(worst, blocked);
    worst_raw = std::max(worst_raw, r.blocked());
    idle_before += r.last_cmd < r.rise - 1 ? 1 : 0;
    total += blocked;
    ++windows;
  }
  b.h.note("%s: RL %d, %d updates, %d windows, blocked clocks max %d mean %.1f", test, rl, done,
           windows, worst, windows ? total / windows : 0.0);
  b.h.note("%s: %d windows found the controller idle before the request, largest span from its "
           "last command %d clocks",
           test, idle_before, worst_raw);
  b.h.check(done == updates && windows == updates, "%s: %d updates and %d windows of %d", test,
            done, windows, updates);
  b.h.check(b.h.update_timeouts() == 0, "%s: %llu requests withdrawn", test,
            static_cast<unsigned long long>(b.h.update_timeouts()));
  uint32_t irq   = irq_status(b);
  uint32_t proto = b.apb().rd(PK_REG_PROTO);
  b.h.check(!(irq & (PK_IRQ_ROLLBACK | PK_IRQ_UPD_TIMEOUT | PK_IRQ_UPD_DEADLINE | PK_IRQ_PROTO |
                     PK_IRQ_ALARM)),
            "%s: IRQ_STATUS 0x%03x (PROTO 0x%x) after in-eye updates", test, irq, proto);
  return close_update(b, test, 10 * static_cast<uint64_t>(updates));
}

int test_update_cost(const TestArgs& args) {
  return run_update_cost(args, 8, static_cast<int>(soak_length(args, 1000)), "update_cost");
}
int test_update_cost_rl16(const TestArgs& args) {
  return run_update_cost(args, 16, static_cast<int>(soak_length(args, 1000)), "update_cost_rl16");
}

// ============================================================================
// update_timeout
// ============================================================================
// Withdrawal at RESP_TIMEOUT, the retry after the quiet interval and BACKOFF,
// and a grant in the clock the timeout expires.
int test_update_timeout(const TestArgs& args) {
  const char* test = "update_timeout";
  Bench       b(args);
  bring_up(b);
  const int kTimeout = 200, kBackoff = 300, kAck = 4;
  set_phyupd(b, kTimeout, 64, kAck);
  set_phyupd_time(b, kBackoff, 16);
  Controller& ctrl      = b.ctrl();
  ctrl.config().traffic = true;
  ctrl.config().grant   = Grant::Deny;
  b.h.run(300);

  // Overrides on three lanes
  std::array<LaneRestore, kRxLanes> live = b.h.restored();
  std::array<LaneRestore, kRxLanes> shadow = live;
  AfeCodes old_codes = b.h.codes(), new_codes = b.h.codes();
  for (int n = 0; n < 3; ++n) {
    int lane     = static_cast<int>((args.seed * 5 + 7 * n) % kRxLanes);
    shadow[lane] = open_setting(b, lane, 8, 4);
    write_shadow(b, lane, shadow[lane]);
    apply_codes(new_codes, lane, shadow[lane]);
  }
  clear_irq(b);
  size_t first = b.watch.requests.size();
  b.apb().wr(PK_REG_CTRL, PK_CTRL_UPDATE_REQ);

  // Three withdrawals
  const int kRounds = 3;
  int       held    = -1;
  for (int round = 0; round < kRounds; ++round) {
    size_t index = first + static_cast<size_t>(round);
    bool   ended = b.h.run_until(
        [&] { return b.watch.requests.size() > index && b.watch.requests[index].done(); },
        static_cast<uint64_t>(kTimeout + kBackoff + 400));
    if (!b.h.check(ended, "%s: request %d not raised and withdrawn", test, round)) break;
    const Request& r = b.watch.requests[index];
    int duration     = static_cast<int>(r.fall - r.rise);
    b.h.note("%s: request %d from %lld withdrawn at %lld, high %d clocks", test, round,
             static_cast<long long>(r.rise), static_cast<long long>(r.fall), duration);
    b.h.check(r.type == kTypeTrack && !r.granted(), "%s: request %d type %d granted %d", test, round,
              r.type, r.granted());
    b.h.check(duration == kTimeout || duration == kTimeout + 1,
              "%s: request %d high %d clocks, RESP_TIMEOUT %d", test, round, duration, kTimeout);
    if (round == 0) held = duration;
    b.h.check(duration == held, "%s: request %d high %d clocks, the first %d", test, round, duration,
              held);
    b.h.check(b.h.codes() == old_codes, "%s: AFE codes changed by withdrawn request %d", test,
              round);

    b.h.run(4);
    uint32_t irq = irq_status(b);
    b.h.check(irq & PK_IRQ_UPD_TIMEOUT, "%s: UPD_TIMEOUT not raised by withdrawal %d (0x%03x)", test,
              round, irq);
    b.h.check(b.h.irq(), "%s: irq low with UPD_TIMEOUT enabled", test);
    clear_irq(b, PK_IRQ_UPD_TIMEOUT);
    for (int lane = 0; lane < kRxLanes; ++lane) {
      if (rx_word(shadow[lane]) != rx_word(live[lane])) {
        check_lane_regs(b, lane, live[lane], &shadow[lane], nullptr, test);
      }
    }
    if (round > 0) {
      const Request& before = b.watch.requests[index - 1];
      int gap = static_cast<int>(r.rise - before.fall);
      b.h.note("%s: retry %d rose %d clocks after the withdrawal", test, round, gap);
      b.h.check(gap >= kAck + kBackoff - 1 && gap <= kAck + kBackoff + 2,
                "%s: retry %d rose %d clocks after the withdrawal, ACK_LATENCY + BACKOFF = %d",
                test, round, gap, kAck + kBackoff);
    }
  }

  // A grant in the last clock the request is high counts
  if (held > 0) {
    ctrl.config().grant        = Grant::AtTimeout;
    ctrl.config().resp_timeout = held - 1;
    ctrl.config().grant_delay  = 0;
    b.h.expect_swap(new_codes);
    size_t index = first + kRounds;
    bool   ended = b.h.run_until(
        [&] { return b.watch.requests.size() > index && b.watch.requests[index].done(); },
        static_cast<uint64_t>(kTimeout + kBackoff + 400));
    if (b.h.check(ended, "%s: request after the retries not ended", test)) {
      const Request& r = b.watch.requests[index];
      b.h.note("%s: grant at %lld for the request of %lld, fall at %lld", test,
               static_cast<long long>(r.grant), static_cast<long long>(r.rise),
               static_cast<long long>(r.fall));
      b.h.check(r.granted() && r.grant == r.rise + held - 1,
                "%s: grant in the timeout clock %lld not taken (grant %lld)", test,
                static_cast<long long>(r.rise + held - 1), static_cast<long long>(r.grant));
      b.h.check(b.h.codes() == new_codes, "%s: overrides not swapped in after the late grant", test);
      b.h.run(8);
      uint32_t irq = irq_status(b);
      b.h.check(!(irq & PK_IRQ_UPD_TIMEOUT), "%s: UPD_TIMEOUT raised by a granted request", test);
    }
  }
  ctrl.config().grant = Grant::Prompt;
  b.h.run(2000);
  ctrl.drain();
  return close_update(b, test, 1000);
}

// ============================================================================
// update_denied
// ============================================================================
// A long denial at the default timeout and backoff, a late grant, and a new
// override written while the request is backed off.
int test_update_denied(const TestArgs& args) {
  const char* test = "update_denied";
  Bench       b(args);
  bring_up(b);
  const int kTimeout = 256, kBackoff = 1024, kAck = 4;
  Controller& ctrl      = b.ctrl();
  ctrl.config().traffic = true;
  ctrl.config().grant   = Grant::Deny;
  b.h.run(300);

  const int   lane   = static_cast<int>(args.seed % kRxLanes);
  LaneRestore old    = b.h.restored()[lane];
  LaneRestore first  = open_setting(b, lane, 8, 4);
  AfeCodes    before = b.h.codes();
  write_shadow(b, lane, first);
  clear_irq(b);
  size_t start = b.watch.requests.size();
  b.apb().wr(PK_REG_CTRL, PK_CTRL_UPDATE_REQ);

  // Denied rounds
  const int kRounds = 6;
  for (int round = 0; round < kRounds; ++round) {
    size_t index = start + static_cast<size_t>(round);
    bool   ended = b.h.run_until(
        [&] { return b.watch.requests.size() > index && b.watch.requests[index].done(); },
        static_cast<uint64_t>(kTimeout + kBackoff + 400));
    if (!b.h.check(ended, "%s: denied round %d not ended", test, round)) break;
    const Request& r = b.watch.requests[index];
    b.h.check(!r.granted() && r.fall - r.rise <= kTimeout + 1,
              "%s: round %d granted %d, high %lld clocks", test, round, r.granted(),
              static_cast<long long>(r.fall - r.rise));
    if (round > 0) {
      int64_t gap = r.rise - b.watch.requests[index - 1].fall;
      b.h.check(gap >= kAck + kBackoff - 1 && gap <= kAck + kBackoff + 2,
                "%s: round %d rose %lld clocks after the withdrawal", test, round,
                static_cast<long long>(gap));
    }
    b.h.check(b.h.codes() == before, "%s: AFE codes changed while denied", test);
  }
  uint32_t irq = irq_status(b);
  b.h.check(irq & PK_IRQ_UPD_TIMEOUT, "%s: no UPD_TIMEOUT after the denial", test);
  check_lane_regs(b, lane, old, &first, nullptr, test);

  // A new override while backed off replaces the pending shadow
  b.h.run_until([&] { return !b.h.phyupd_req(); }, 2000);
  LaneRestore second = open_setting(b, lane, 8, 4);
  write_shadow(b, lane, second);
  AfeCodes expect = before;
  apply_codes(expect, lane, second);
  check_lane_regs(b, lane, old, &second, nullptr, test);

  // Late grant, well past ACK_LATENCY but inside RESP_TIMEOUT
  ctrl.config().grant       = Grant::Late;
  ctrl.config().grant_delay = 100;
  b.h.expect_swap(expect);
  size_t index = b.watch.requests.size();
  bool   swapped = b.h.run_until(
      [&] { return b.watch.requests.size() > index && b.watch.requests[index].done(); },
      static_cast<uint64_t>(kBackoff + kTimeout + 600));
  if (b.h.check(swapped, "%s: no late-granted window", test)) {
    const Request& r = b.watch.requests[index];
    b.h.note("%s: request %lld granted %lld clocks after it rose, fell at %lld", test,
             static_cast<long long>(r.rise), static_cast<long long>(r.grant - r.rise),
             static_cast<long long>(r.fall));
    b.h.check(r.granted() && r.grant - r.rise >= 100, "%s: late grant not taken", test);
    b.h.check(b.h.codes() == expect, "%s: AFE codes after the late grant", test);
    check_lane_regs(b, lane, second, &second, &old, test);
  }

  ctrl.config().grant = Grant::Prompt;
  b.h.run(1000);
  ctrl.drain();
  b.h.check(b.h.update_timeouts() == static_cast<uint64_t>(kRounds) + 1 ||
                b.h.update_timeouts() == static_cast<uint64_t>(kRounds),
            "%s: %llu withdrawals", test, static_cast<unsigned long long>(b.h.update_timeouts()));
  return close_update(b, test, 2000);
}

// ============================================================================
// late_ack_withdrawn
// ============================================================================
// An acknowledge from the withdrawal clock on, held ACK_LATENCY clocks: first
// after a timeout, then after a withdrawal for an alarm crossing.
int test_late_ack_withdrawn(const TestArgs& args) {
  const char* test = "late_ack_withdrawn";
  Bench       b(args);
  bring_up(b);
  const int kAck = 4, kBackoff = 200;
  set_phyupd(b, 100, 64, kAck);
  set_phyupd_time(b, kBackoff, 16);
  set_monitor(b, 10, 8, 0xFFFF);
  Controller& ctrl      = b.ctrl();
  ctrl.config().traffic = true;
  ctrl.config().release = kAck;
  ctrl.config().grant   = Grant::AfterWithdraw;
  b.h.run(300);

  const int   lane = static_cast<int>(args.seed % kDqLanes);
  LaneRestore old  = b.h.restored()[lane];
  LaneRestore next = open_setting(b, lane, 8, 4);
  AfeCodes    before = b.h.codes();
  write_shadow(b, lane, next);
  clear_irq(b);
  b.apb().wr(PK_REG_PROTO, 0xFFFFFFFFu);

  // Withdrawal at the timeout
  size_t index = b.watch.requests.size();
  b.apb().wr(PK_REG_CTRL, PK_CTRL_UPDATE_REQ);
  bool two = b.h.run_until([&] { return b.watch.requests.size() > index + 1; }, 2000);
  if (b.h.check(two, "%s: no retry after the timeout", test)) {
    const Request& r     = b.watch.requests[index];
    const Request& retry = b.watch.requests[index + 1];
    int64_t        last_ack = -1;
    for (int64_t clock : b.watch.stray_acks) {
      if (clock >= r.fall && clock < retry.rise) last_ack = std::max(last_ack, clock);
    }
    b.h.note("%s: withdrawn at %lld, acknowledge until %lld, retry at %lld", test,
             static_cast<long long>(r.fall), static_cast<long long>(last_ack),
             static_cast<long long>(retry.rise));
    b.h.check(!r.granted(), "%s: withdrawn request taken as granted", test);
    b.h.check(last_ack == r.fall + kAck - 1, "%s: late acknowledge not seen from %lld to %lld", test,
              static_cast<long long>(r.fall), static_cast<long long>(r.fall + kAck - 1));
    b.h.check(retry.rise - (last_ack + 1) >= kAck + kBackoff - 1,
              "%s: retry %lld clocks after the late acknowledge fell, quiet %d and BACKOFF %d", test,
              static_cast<long long>(retry.rise - (last_ack + 1)), kAck, kBackoff);
    b.h.check(b.h.codes() == before, "%s: late acknowledge opened a window", test);
  }
  uint32_t proto = b.apb().rd(PK_REG_PROTO);
  uint32_t irq   = irq_status(b);
  b.h.check(proto & PK_PROTO_ACK_NO_REQ, "%s: PROTO 0x%x without bit 4", test, proto);
  b.h.check((irq & PK_IRQ_PROTO) && (irq & PK_IRQ_UPD_TIMEOUT), "%s: IRQ_STATUS 0x%03x", test, irq);
  check_lane_regs(b, lane, old, &next, nullptr, test);

  // Withdrawal for an alarm crossing, acknowledged late
  set_phyupd(b, 3000, 64, kAck);
  ctrl.config().grant = Grant::Deny;
  b.h.run_until([&] { return b.h.phyupd_req(); }, 3000);
  b.h.run(200);
  b.apb().wr(PK_REG_PROTO, 0xFFFFFFFFu);
  clear_irq(b);
  const Request* tracking = b.watch.last(kTypeTrack);
  b.h.check(tracking && !tracking->done(), "%s: no tracking request pending", test);
  ctrl.config().grant = Grant::AfterWithdraw;
  int     alarm_lane  = (lane + 3) % kDqLanes;
  int64_t crossing    = cross_alarm(b, {alarm_lane}, test);
  const Request* retrain = wait_rise(b, kTypeRetrain, crossing - 64, 2000);
  if (b.h.check(retrain != nullptr && tracking != nullptr, "%s: no retrain request", test)) {
    tracking          = b.watch.last(kTypeTrack);
    int64_t withdrawn = tracking->fall;
    int64_t last_ack  = -1;
    for (int64_t clock : b.watch.stray_acks) {
      if (clock >= withdrawn && clock < retrain->rise) last_ack = std::max(last_ack, clock);
    }
    b.h.note("%s: crossing %lld, tracking withdrawn %lld, late acknowledge until %lld, retrain "
             "request %lld",
             test, static_cast<long long>(crossing), static_cast<long long>(withdrawn),
             static_cast<long long>(last_ack), static_cast<long long>(retrain->rise));
    b.h.check(withdrawn >= crossing - 64 && withdrawn - tracking->rise < 3000,
              "%s: tracking request not withdrawn for the crossing", test);
    b.h.check(last_ack >= withdrawn, "%s: no late acknowledge seen", test);
    b.h.check(retrain->rise - (last_ack + 1) >= kAck,
              "%s: retrain request %lld clocks after the late acknowledge fell, quiet %d", test,
              static_cast<long long>(retrain->rise - (last_ack + 1)), kAck);
    b.h.check(retrain->rise - crossing <= kRetrainBound, "%s: retrain request %lld after crossing",
              test, static_cast<long long>(retrain->rise - crossing));
    b.h.check(!retrain->granted(), "%s: stale acknowledge taken as the retrain grant", test);

    // No job runs on the stale acknowledge, then a normal grant
    b.h.run(40);
    uint32_t status = b.apb().rd(PK_REG_STATUS);
    b.h.check(!(status & PK_STATUS_TRAINING) && b.h.phyupd_req() && !retrain->granted(),
              "%s: retrain started without a grant (STATUS 0x%x)", test, status);
    ctrl.config().grant   = Grant::Prompt;
    ctrl.config().release = 0;
    finish_retrain(b, test);
  }
  proto = b.apb().rd(PK_REG_PROTO);
  b.h.check(proto & PK_PROTO_ACK_NO_REQ, "%s: PROTO 0x%x without bit 4 after the second late "
            "acknowledge", test, proto);
  b.h.check(irq_status(b) & PK_IRQ_TRAIN_DONE, "%s: no TRAIN_DONE after the retrain", test);
  ctrl.config().traffic = false;
  ctrl.drain();
  report_traffic(b, test);
  b.h.finish();
  return b.h.errors();
}

// ============================================================================
// monitor_exact
// ============================================================================
int test_monitor_exact(const TestArgs& args) {
  const char* test = "monitor_exact";
  Bench       b(args);
  bring_up(b);
  Controller& ctrl         = b.ctrl();
  ctrl.config().traffic    = true;
  ctrl.config().read_share = 0.6;
  b.h.run(500);

  int previous_log2 = 10, snapshots = 0;
  for (int log2 : {8, 6}) {
    // Alarms out of reach, old contents aged out, counters cleared
    set_monitor(b, log2, 0xFFFF, 0xFFFF);
    b.h.run(static_cast<uint64_t>(16) << std::max(previous_log2, log2));
    previous_log2 = log2;
    mon_clear(b, test);
    check_exact(b, test);
    if (!calibrate_phase(b, static_cast<int>(args.seed % kRxLanes), test)) break;
    mon_clear(b, test);
    check_windows_exact(b, test);

    int rounds = log2 == 8 ? 12 : 8;
    for (int round = 0; round < rounds; ++round) {
      random_errors(b, (int64_t(5) << log2) + static_cast<int64_t>(b.rng() % 256), 0.3, 0.15);
      check_windows_exact(b, test);
      check_exact(b, test);
      ++snapshots;
    }
    b.h.note("%s: BUCKET_LOG2 %d, CRC_RD %u/%u, CRC_WR %u/%u, slice window %u", test, log2,
             b.ref.exact().crc_read(0), b.ref.exact().crc_read(1), b.ref.exact().crc_write(0),
             b.ref.exact().crc_write(1), b.ref.window().slice_window());
  }
  b.h.note("%s: %d snapshots, %llu reads and %llu write CRC words injected", test, snapshots,
           static_cast<unsigned long long>(b.inject.reads_injected),
           static_cast<unsigned long long>(b.inject.writes_injected));
  b.h.check(b.inject.injected_closed == 0, "%s: %llu injected reads met a closed eye", test,
            static_cast<unsigned long long>(b.inject.injected_closed));
  b.h.check(b.watch.count(kTypeRetrain) == 0, "%s: retrain requested with alarms out of reach", test);

  // MON_CLEAR empties the exact counters
  mon_clear(b, test);
  check_exact(b, test);
  ctrl.config().traffic = false;
  ctrl.drain();
  report_traffic(b, test);
  b.h.finish();
  return b.h.errors();
}

// ============================================================================
// monitor_saturate
// ============================================================================
// One byte group's lanes carry an illegal pair in every pair of back-to-back
// reads until each of their windows holds more than the 16-bit maximum. The
// clock in which a MON_CLEAR takes effect is on no port, so each count left
// by a clear must equal the events of the bursts from one cut on, the same
// cut on every counter and at the same distance from the write every time.
struct BurstEvents {
  int64_t                   clock = 0;  // return on the DFI
  std::array<int, kRxLanes> illegal{};
  std::array<bool, kGroups> crc_fail{};
};

// Plans `pairs(lane, burst)` illegal pairs on each lane of every read and
// records the events of each burst as the codec model decodes them
void plan_bursts(Bench& b, std::vector<BurstEvents>& bursts,
                 const std::function<int(int lane, size_t burst)>& pairs) {
  b.inject.read_plan = [&b, &bursts, pairs](int64_t clock, uint32_t addr, PairPlan& plan) {
    const LineCode& code = LineCode::shared();
    for (int lane = 0; lane < kRxLanes; ++lane) {
      int count = pairs(lane, bursts.size());
      for (int pair = 0; pair < count; ++pair) {
        plan.pairs[{lane, pair}] = {code.illegal_first(), code.illegal_second()};
      }
    }
    if (plan.pairs.empty()) return false;
    std::array<Symbols, kRxLanes> rx = tlm::read_symbols(b.h.dram().read_memory(addr));
    plan.apply(rx);
    tlm::BurstDecode decode = tlm::decode_burst(rx);
    BurstEvents      events;
    events.clock    = b.inject.read_event(clock);
    events.illegal  = decode.illegal;
    events.crc_fail = decode.crc_fail;
    bursts.push_back(events);
    return true;
  };
}

struct ExactCounts {
  std::array<uint32_t, kRxLanes> illegal{};
  std::array<uint32_t, kGroups>  crc_read{};
  std::array<uint32_t, kGroups>  crc_write{};
};

ExactCounts read_exact(Bench& b) {
  ExactCounts counts;
  for (int lane = 0; lane < kRxLanes; ++lane) {
    counts.illegal[lane] = b.apb().lane_rd(lane, PK_LN_ILLEGAL);
  }
  counts.crc_read[0]  = b.apb().rd(PK_REG_CRC_RD0);
  counts.crc_read[1]  = b.apb().rd(PK_REG_CRC_RD1);
  counts.crc_write[0] = b.apb().rd(PK_REG_CRC_WR0);
  counts.crc_write[1] = b.apb().rd(PK_REG_CRC_WR1);
  return counts;
}

void queue_reads(Bench& b, int count) {
  for (int n = 0; n < count; ++n) b.ctrl().read(static_cast<uint32_t>(n % 16) * 64u);
}

bool wait_quiet(Bench& b, const char* test) {
  bool quiet = b.h.run_until([&] { return b.ctrl().quiet() && b.inject.idle(); }, 20000);
  return b.h.check(quiet, "%s: reads not drained", test);
}

// Bursts from which a counter left by a clear can have counted, latest first
using BurstCount = std::function<uint32_t(const BurstEvents&)>;

std::vector<int> restart_cuts(const std::vector<BurstEvents>& bursts, const BurstCount& events,
                              uint32_t value) {
  std::vector<int> cuts;
  uint32_t         suffix = 0;
  for (int n = static_cast<int>(bursts.size()) - 1; n >= 0; --n) {
    suffix += events(bursts[static_cast<size_t>(n)]);
    if (suffix == value) cuts.push_back(n);
  }
  return cuts;
}

int test_monitor_saturate(const TestArgs& args) {
  const char*    test             = "monitor_saturate";
  const int      group            = static_cast<int>(args.seed % kGroups);
  const uint32_t lanes            = (0xFFu << (kGroupDq * group)) | (1u << (kDqLanes + group));
  const int      kLog2            = 10;
  const int      kSaturatingReads = 3400;  // 68,000 pairs a lane, 2,464 if wrapped
  const uint32_t kMax             = 0xFFFFu;
  Bench          b(args);
  bring_up(b);
  Controller& ctrl = b.ctrl();

  // The first alarm crossing stops escalation, so no retrain clears the windows
  b.apb().wr(PK_REG_RETRAIN, 0);
  set_monitor(b, kLog2, kMax, kMax);
  for (int n = 0; n < 16; ++n) ctrl.write(static_cast<uint32_t>(n) * 64u, ctrl.random_burst());
  ctrl.drain();
  b.h.run(ctrl.config().hazard);
  check_clean_link(b, test);
  clear_irq(b);

  // --------------------------------------------------------------------------
  // Saturation
  // --------------------------------------------------------------------------
  std::vector<BurstEvents> bursts;
  bursts.reserve(kSaturatingReads);
  plan_bursts(b, bursts, [lanes](int lane, size_t) { return ((lanes >> lane) & 1u) ? kPairs : 0; });
  const int64_t start = b.now();
  queue_reads(b, kSaturatingReads);
  wait_quiet(b, test);
  b.inject.read_plan = nullptr;
  b.h.note("%s: %zu bursts with every pair illegal on lanes 0x%05x in %lld clocks", test,
           bursts.size(), lanes, static_cast<long long>(b.now() - start));
  b.h.check(bursts.size() == static_cast<size_t>(kSaturatingReads), "%s: %zu of %d reads injected",
            test, bursts.size(), kSaturatingReads);

  ExactCounts want;
  for (const auto& burst : bursts) {
    for (int lane = 0; lane < kRxLanes; ++lane) want.illegal[lane] += burst.illegal[lane];
    for (int g = 0; g < kGroups; ++g) want.crc_read[g] += burst.crc_fail[g] ? 1 : 0;
  }
  ExactCounts seen = read_exact(b);
  for (int lane = 0; lane < kRxLanes; ++lane) {
    uint32_t injected = ((lanes >> lane) & 1u) ? static_cast<uint32_t>(kPairs * bursts.size()) : 0;
    b.h.check(want.illegal[lane] == injected,
              "%s: codec model decodes %u illegal pairs on lane %d, %u injected", test,
              want.illegal[lane], lane, injected);
    b.h.check(seen.illegal[lane] == injected, "%s: lane %d ILLEGAL %u, %u injected", test, lane,
              seen.illegal[lane], injected);
  }
  for (int g = 0; g < kGroups; ++g) {
    b.h.check(seen.crc_read[g] == want.crc_read[g], "%s: CRC_RD%d %u, codec model %u", test, g,
              seen.crc_read[g], want.crc_read[g]);
    b.h.check(seen.crc_write[g] == 0, "%s: CRC_WR%d %u with no write CRC corrupted", test, g,
              seen.crc_write[g]);
  }

  // Every lane window and the slice window well past the maximum
  uint64_t slice_events = 0;
  for (int lane = 0; lane < kRxLanes; ++lane) {
    uint32_t window = b.apb().lane_rd(lane, PK_LN_WINDOW) & 0xFFFFu;
    uint32_t expect = std::min<uint32_t>(want.illegal[lane], kMax);
    b.h.check(window == expect, "%s: lane %d WINDOW %u after %u pairs, saturated %u", test, lane,
              window, want.illegal[lane], expect);
    slice_events += want.illegal[lane];
  }
  slice_events += want.crc_read[0] + want.crc_read[1];
  uint32_t slice = b.apb().rd(PK_REG_SLICE_WINDOW) & 0xFFFFu;
  b.h.check(slice == kMax, "%s: SLICE_WINDOW %u after %llu events, saturated %u", test, slice,
            static_cast<unsigned long long>(slice_events), kMax);

  // Alarms at the highest level, escalation stopped at once
  uint32_t alarms = b.apb().rd(PK_REG_ALARMS);
  uint32_t want_alarms = lanes | (1u << kRxLanes);
  b.h.check(alarms == want_alarms, "%s: ALARMS 0x%05x, expected 0x%05x", test, alarms, want_alarms);
  for (int lane = 0; lane < kRxLanes; ++lane) {
    bool raised = (b.apb().lane_rd(lane, PK_LN_LANE_STAT) & PK_LN_STAT_ALARM) != 0;
    b.h.check(raised == (((lanes >> lane) & 1u) != 0), "%s: lane %d LANE_STAT alarm %d", test, lane,
              raised);
  }
  uint32_t irq = irq_status(b);
  b.h.check((irq & PK_IRQ_ALARM) && (irq & PK_IRQ_ESCALATION),
            "%s: IRQ_STATUS 0x%03x without ALARM and ESCALATION", test, irq);
  int state = retrain_state(b);
  b.h.check(state == 3, "%s: retrain state %d, escalation stopped is 3", test, state);

  // --------------------------------------------------------------------------
  // MON_CLEAR among events
  // --------------------------------------------------------------------------
  // Pair counts of 1 to 20 that differ from burst to burst and lane to lane
  // make the count left by a clear name its cut, and a lost or doubled burst
  // match no cut. The write is swept over a few offsets into the stream.
  const SliceTiming& timing   = b.h.timing();
  const int64_t      pipeline = ctrl.rdlat() - timing.dfi_to_dram() - timing.rl;
  const int          kClearReads = 160;
  int64_t            distance[2] = {INT64_MIN, INT64_MIN};  // illegal pairs, CRC failures
  for (int sweep = 0; sweep < 3; ++sweep) {
    bool gap_clear = b.h.run_until(
        [&] {
          if (b.watch.ctrl_refs.empty()) return false;
          int64_t ref = b.watch.ctrl_refs.back();
          return b.now() > ref + timing.trfc + 8 && b.now() + 2 * kClearReads < ref + timing.trefi;
        },
        static_cast<uint64_t>(2 * timing.trefi));
    if (!b.h.check(gap_clear, "%s: no refresh interval with room for %d reads", test,
                   kClearReads)) {
      break;
    }
    bursts.clear();
    plan_bursts(b, bursts, [lanes, sweep](int lane, size_t burst) {
      if (!((lanes >> lane) & 1u)) return 0;
      return 1 + static_cast<int>((7 * burst + 3 * static_cast<size_t>(lane) + 5 * sweep) % kPairs);
    });
    queue_reads(b, kClearReads);
    const int64_t lead = 64 + 5 * sweep;
    b.h.run_until([&] { return !bursts.empty() && b.now() >= bursts.front().clock + lead; }, 400);
    b.apb().wr(PK_REG_CTRL, PK_CTRL_MON_CLEAR);
    const int64_t write = b.now() - 1;
    wait_quiet(b, test);
    b.inject.read_plan = nullptr;
    seen = read_exact(b);

    // Bursts back to back over the clocks the clear can take effect in
    bool back_to_back = bursts.size() == static_cast<size_t>(kClearReads);
    for (size_t n = 1; back_to_back && n < bursts.size(); ++n) {
      back_to_back = bursts[n].clock == bursts[n - 1].clock + 1;
    }
    back_to_back = back_to_back && bursts.front().clock + 32 <= write &&
                   bursts.back().clock >= write + 4 + pipeline + 32;
    if (!b.h.check(back_to_back, "%s: clear %d at %lld without back-to-back bursts around it", test,
                   sweep, static_cast<long long>(write))) {
      break;
    }

    // Each counter must hold the events of its bursts from one cut on. A
    // CRC failure is known only at the end of its burst, so the CRC counters
    // may cut at another burst than the illegal-pair counters, but each kind
    // keeps its distance from the write.
    auto check_cut = [&](const char* name, uint32_t value, const BurstCount& events, int kind) {
      std::vector<int> cuts = restart_cuts(bursts, events, value);
      if (!b.h.check(!cuts.empty(), "%s: clear %d, %s %u is the count of no run of bursts up to "
                     "the last", test, sweep, name, value)) {
        return -1;
      }
      // The counters restart with the events of the clearing clock, within 4
      // clocks of the write and at most the read pipeline before the return
      for (int cut : cuts) {
        int64_t offset = bursts[static_cast<size_t>(cut)].clock - write;
        if (offset < 0 || offset > 4 + pipeline) continue;
        if (distance[kind] != INT64_MIN && offset != distance[kind]) continue;
        if (cuts.size() == 1) distance[kind] = offset;
        return cut;
      }
      b.h.fail("%s: clear %d, %s %u restarts at the burst returned %lld clocks from the write, 0 "
               "to %lld allowed, %lld at the first clear", test, sweep, name, value,
               static_cast<long long>(bursts[static_cast<size_t>(cuts.front())].clock - write),
               static_cast<long long>(4 + pipeline), static_cast<long long>(distance[kind]));
      return -1;
    };

    int cut = -1;
    for (int lane = 0; lane < kRxLanes; ++lane) {
      if (!((lanes >> lane) & 1u)) {
        b.h.check(seen.illegal[lane] == 0, "%s: clear %d, lane %d ILLEGAL %u with no event", test,
                  sweep, lane, seen.illegal[lane]);
        continue;
      }
      char name[32];
      std::snprintf(name, sizeof name, "lane %d ILLEGAL", lane);
      int lane_cut = check_cut(
          name, seen.illegal[lane],
          [lane](const BurstEvents& e) { return static_cast<uint32_t>(e.illegal[lane]); }, 0);
      if (lane_cut < 0) continue;
      if (cut < 0) cut = lane_cut;
      b.h.check(lane_cut == cut, "%s: clear %d, lane %d restarts at burst %d, another lane at %d",
                test, sweep, lane, lane_cut, cut);
    }
    int crc_cut = -1;
    for (int g = 0; g < kGroups; ++g) {
      b.h.check(seen.crc_write[g] == 0, "%s: clear %d, CRC_WR%d %u", test, sweep, g,
                seen.crc_write[g]);
      if (g != group) {
        b.h.check(seen.crc_read[g] == 0, "%s: clear %d, CRC_RD%d %u with no event", test, sweep, g,
                  seen.crc_read[g]);
        continue;
      }
      char name[32];
      std::snprintf(name, sizeof name, "CRC_RD%d", g);
      crc_cut = check_cut(
          name, seen.crc_read[g],
          [g](const BurstEvents& e) { return e.crc_fail[g] ? 1u : 0u; }, 1);
    }
    if (cut >= 0 && crc_cut >= 0) {
      b.h.note("%s: clear %d written at %lld, ILLEGAL restarts at the burst returned %lld clocks "
               "later, CRC_RD%d at the one returned %lld clocks later, %zu bursts",
               test, sweep, static_cast<long long>(write),
               static_cast<long long>(bursts[static_cast<size_t>(cut)].clock - write), group,
               static_cast<long long>(bursts[static_cast<size_t>(crc_cut)].clock - write),
               bursts.size());
    }
  }

  slice = b.apb().rd(PK_REG_SLICE_WINDOW) & 0xFFFFu;
  b.h.check(slice == kMax, "%s: SLICE_WINDOW %u after the clears, saturated %u", test, slice, kMax);
  check_no_request(b, kTypeRetrain, 0, test, "with RETRAIN_LIMIT 0");
  b.h.check(b.inject.injected_closed == 0, "%s: %llu injected reads met a closed eye", test,
            static_cast<unsigned long long>(b.inject.injected_closed));
  b.h.check(b.inject.reads_compared == b.inject.reads_injected,
            "%s: %llu of %llu injected reads compared with the codec model", test,
            static_cast<unsigned long long>(b.inject.reads_compared),
            static_cast<unsigned long long>(b.inject.reads_injected));
  report_traffic(b, test);
  b.h.note("%s: %llu clocks", test, static_cast<unsigned long long>(b.h.now()));
  b.h.finish();
  return b.h.errors();
}

// ============================================================================
// monitor_ends
// ============================================================================
// Alarm levels at 0 and 0xFFFF, then a slice bucket filled past 0xFFFF that
// leaves the window while illegal pairs and CRC failures keep arriving. The
// window registers follow the reference throughout, so the saturated bucket
// must leave exactly the count of the other fifteen behind it.

// ALARMS and every lane's LANE_STAT alarm bit against the reference
void check_alarm_bits(Bench& b, const char* test, const char* when) {
  b.ref.advance(b.now() - 1);
  const uint32_t want   = b.ref.window().alarms();
  const uint32_t alarms = b.apb().rd(PK_REG_ALARMS);
  b.h.check(alarms == want, "%s: %s, ALARMS 0x%05x, reference 0x%05x", test, when, alarms, want);
  for (int lane = 0; lane < kRxLanes; ++lane) {
    bool raised = (b.apb().lane_rd(lane, PK_LN_LANE_STAT) & PK_LN_STAT_ALARM) != 0;
    bool wanted = ((want >> lane) & 1u) != 0;
    b.h.check(raised == wanted, "%s: %s, lane %d LANE_STAT alarm %d, reference %d", test, when,
              lane, raised, wanted);
  }
}

int test_monitor_ends(const TestArgs& args) {
  const char*    test         = "monitor_ends";
  const int      kLog2        = 8;
  const uint32_t kMax         = 0xFFFFu;
  const int      kStreamReads = 300;
  const int64_t  kMargin      = 8;
  Bench          b(args);
  bring_up(b);
  Controller&        ctrl   = b.ctrl();
  const SliceTiming& timing = b.h.timing();

  // The first alarm crossing stops escalation, so no retrain clears the windows
  b.apb().wr(PK_REG_RETRAIN, 0);
  for (int n = 0; n < 16; ++n) ctrl.write(static_cast<uint32_t>(n) * 64u, ctrl.random_burst());
  ctrl.drain();
  b.h.run(ctrl.config().hazard);
  check_clean_link(b, test);
  clear_irq(b);

  // --------------------------------------------------------------------------
  // Levels at zero
  // --------------------------------------------------------------------------
  set_monitor(b, kLog2, 0, 0);
  b.h.run(16);
  check_alarm_bits(b, test, "levels 0");
  uint32_t irq = irq_status(b);
  b.h.check((irq & PK_IRQ_ALARM) && (irq & PK_IRQ_ESCALATION),
            "%s: levels 0, IRQ_STATUS 0x%03x without ALARM and ESCALATION", test, irq);
  int state = retrain_state(b);
  b.h.check(state == 3, "%s: levels 0, retrain state %d, escalation stopped is 3", test, state);

  set_monitor(b, kLog2, 0, 0, false);
  b.h.run(16);
  check_alarm_bits(b, test, "levels 0, ALARM_EN 0");
  const int64_t quiet_from = b.now();

  // --------------------------------------------------------------------------
  // Bucket phase at the maximum levels
  // --------------------------------------------------------------------------
  set_monitor(b, kLog2, kMax, kMax);
  const int64_t bucket     = b.ref.bucket();
  ctrl.config().traffic    = true;
  ctrl.config().read_share = 0.6;
  calibrate_phase(b, static_cast<int>(args.seed % kRxLanes), test);

  // A clear window restarts escalation
  b.h.run_until([&] { return b.now() >= quiet_from + 17 * bucket; },
                static_cast<uint64_t>(17 * bucket));
  state = retrain_state(b);
  b.h.check(state == 0, "%s: retrain state %d after a window with no alarm, expected 0", test,
            state);
  mon_clear(b, test);
  check_exact(b, test);
  check_windows_exact(b, test);

  // --------------------------------------------------------------------------
  // One saturated slice bucket, cleared counters among its events
  // --------------------------------------------------------------------------
  // Every pair of every lane is illegal in back-to-back reads that return
  // inside one bucket. The bucket takes up to 240 of them, and 183 pass
  // 0xFFFF slice events on their illegal pairs alone.
  ctrl.config().traffic = false;
  ctrl.drain();
  wait_quiet(b, test);
  clear_irq(b);
  const int64_t lead = ctrl.rdlat() + 1;
  bool          room = b.h.run_until(
      [&] {
        if (b.watch.ctrl_refs.empty()) return false;
        int64_t ref  = b.watch.ctrl_refs.back();
        int64_t into = b.ref.into_bucket(b.now() + lead);
        return b.now() > ref + timing.trfc + 8 && b.now() + kStreamReads + 64 < ref + timing.trefi &&
               into >= bucket - 24 && into < bucket - 16;
      },
      static_cast<uint64_t>(4 * timing.trefi));
  if (!b.h.check(room, "%s: no bucket inside a refresh interval for %d reads", test, kStreamReads)) {
    b.h.finish();
    return b.h.errors();
  }
  const int64_t target = b.now() + lead - b.ref.into_bucket(b.now() + lead) + bucket;

  std::vector<BurstEvents> bursts;
  bursts.reserve(kStreamReads);
  plan_bursts(b, bursts, [&b, target, bucket, kMargin](int, size_t) {
    int64_t event = b.inject.read_event(b.now());
    return event >= target + kMargin && event < target + bucket - kMargin ? kPairs : 0;
  });
  queue_reads(b, kStreamReads);
  b.h.run_until([&] { return !bursts.empty() && b.now() >= bursts.front().clock + 96; }, 600);
  b.apb().wr(PK_REG_CTRL, PK_CTRL_MON_CLEAR);
  const int64_t write = b.now() - 1;
  wait_quiet(b, test);
  b.inject.read_plan = nullptr;

  bool back_to_back = !bursts.empty() && bursts.front().clock >= target + kMargin &&
                      bursts.back().clock < target + bucket - kMargin;
  uint64_t slice_events = 0;
  for (size_t n = 0; n < bursts.size(); ++n) {
    if (n > 0) back_to_back = back_to_back && bursts[n].clock == bursts[n - 1].clock + 1;
    for (int lane = 0; lane < kRxLanes; ++lane) slice_events += bursts[n].illegal[lane];
    for (int g = 0; g < kGroups; ++g) slice_events += bursts[n].crc_fail[g] ? 1 : 0;
  }
  b.h.note("%s: %zu bursts of every pair illegal from clock %lld, %llu slice events in the bucket "
           "from %lld, MON_CLEAR at %lld",
           test, bursts.size(), static_cast<long long>(bursts.empty() ? -1 : bursts.front().clock),
           static_cast<unsigned long long>(slice_events), static_cast<long long>(target),
           static_cast<long long>(write));
  b.h.check(back_to_back && slice_events > kMax,
            "%s: %zu bursts, %llu slice events, not back to back in one bucket past 0x%x", test,
            bursts.size(), static_cast<unsigned long long>(slice_events), kMax);

  // Each count restarts with the events of one burst returned 0 to 4 + pipeline
  // clocks after the write, the same burst on every lane
  const int64_t pipeline = ctrl.rdlat() - timing.dfi_to_dram() - timing.rl;
  ExactCounts   seen     = read_exact(b);
  auto restart = [&](const char* name, uint32_t value, const BurstCount& events) {
    for (int cut : restart_cuts(bursts, events, value)) {
      int64_t offset = bursts[static_cast<size_t>(cut)].clock - write;
      if (offset >= 0 && offset <= 4 + pipeline) return cut;
    }
    b.h.fail("%s: %s %u after MON_CLEAR at %lld is the count of no run of bursts from 0 to %lld "
             "clocks after it",
             test, name, value, static_cast<long long>(write), static_cast<long long>(4 + pipeline));
    return -1;
  };
  int lane_cut = -1;
  for (int lane = 0; lane < kRxLanes; ++lane) {
    char name[32];
    std::snprintf(name, sizeof name, "lane %d ILLEGAL", lane);
    int cut = restart(name, seen.illegal[lane], [lane](const BurstEvents& e) {
      return static_cast<uint32_t>(e.illegal[lane]);
    });
    if (cut < 0) continue;
    if (lane_cut < 0) lane_cut = cut;
    b.h.check(cut == lane_cut, "%s: lane %d ILLEGAL restarts at burst %d, another lane at %d", test,
              lane, cut, lane_cut);
  }
  for (int g = 0; g < kGroups; ++g) {
    char name[32];
    std::snprintf(name, sizeof name, "CRC_RD%d", g);
    restart(name, seen.crc_read[g], [g](const BurstEvents& e) { return e.crc_fail[g] ? 1u : 0u; });
    b.h.check(seen.crc_write[g] == 0, "%s: CRC_WR%d %u with no write CRC corrupted", test, g,
              seen.crc_write[g]);
  }
  mon_clear(b, test);
  check_exact(b, test);

  // Slice window and alarm at the maximum
  check_windows_exact(b, test);
  irq   = irq_status(b);
  state = retrain_state(b);
  b.h.check((irq & PK_IRQ_ALARM) && (irq & PK_IRQ_ESCALATION),
            "%s: saturated, IRQ_STATUS 0x%03x without ALARM and ESCALATION", test, irq);
  b.h.check(state == 3, "%s: saturated, retrain state %d, escalation stopped is 3", test, state);

  // --------------------------------------------------------------------------
  // Roll-over
  // --------------------------------------------------------------------------
  ctrl.config().traffic = true;
  int saturated = 0, after = 0;
  while (b.now() < target + 18 * bucket) {
    random_errors(b, bucket + static_cast<int64_t>(b.rng() % 64), 0.3, 0.15);
    check_windows_exact(b, test);
    check_exact(b, test);
    if (b.ref.window().slice_window() == kMax) {
      ++saturated;
    } else if (b.now() >= target + 16 * bucket) {
      ++after;
    }
  }
  b.h.note("%s: %d snapshots with the saturated bucket in the window, %d after it left, slice "
           "window %u, CRC_RD %u/%u, CRC_WR %u/%u",
           test, saturated, after, b.ref.window().slice_window(), b.ref.exact().crc_read(0),
           b.ref.exact().crc_read(1), b.ref.exact().crc_write(0), b.ref.exact().crc_write(1));
  b.h.check(saturated > 0 && after > 0,
            "%s: %d snapshots saturated and %d after the roll-over, expected some of each", test,
            saturated, after);

  check_no_request(b, kTypeRetrain, 0, test, "with RETRAIN_LIMIT 0");
  b.h.check(b.inject.injected_closed == 0, "%s: %llu injected reads met a closed eye", test,
            static_cast<unsigned long long>(b.inject.injected_closed));
  ctrl.config().traffic = false;
  ctrl.drain();
  report_traffic(b, test);
  b.h.note("%s: %llu clocks", test, static_cast<unsigned long long>(b.h.now()));
  b.h.finish();
  return b.h.errors();
}

// ============================================================================
// alarm_retrain
// ============================================================================
int test_alarm_retrain(const TestArgs& args) {
  const char* test = "alarm_retrain";
  Bench       b(args);
  bring_up(b);
  set_monitor(b, 10, 8, 0xFFFF);
  Controller& ctrl      = b.ctrl();
  ctrl.config().traffic = true;
  b.h.run(500);
  clear_irq(b);

  // Lane level
  const int lane     = static_cast<int>(args.seed % kDqLanes);
  int64_t   crossing = cross_alarm(b, {lane}, test);
  int64_t   clocks   = crossing >= 0 ? measure_retrain(b, crossing, test, "lane alarm") : -1;
  if (clocks >= 0) {
    uint32_t alarms = b.apb().rd(PK_REG_ALARMS);
    uint32_t stat   = b.apb().lane_rd(lane, PK_LN_LANE_STAT);
    uint32_t irq    = irq_status(b);
    b.h.check(alarms == (1u << lane), "%s: ALARMS 0x%05x after the lane %d crossing", test, alarms,
              lane);
    b.h.check(stat & PK_LN_STAT_ALARM, "%s: lane %d LANE_STAT 0x%x without the alarm bit", test,
              lane, stat);
    b.h.check(irq & PK_IRQ_ALARM, "%s: no ALARM interrupt (0x%03x)", test, irq);
    b.h.check(b.h.phyupd_type() == kTypeRetrain, "%s: request type %d", test, b.h.phyupd_type());
    finish_retrain(b, test);
    check_windows(b, test);
    check_exact(b, test);
    b.h.check(irq_status(b) & PK_IRQ_TRAIN_DONE, "%s: no TRAIN_DONE after the retrain", test);
  }

  // Slice level, every lane below its own level
  set_monitor(b, 10, 0xFFFF, 24);
  clear_irq(b);
  std::vector<int> lanes;
  for (int l = 0; l < kRxLanes; ++l) lanes.push_back((l * 5 + static_cast<int>(args.seed)) % kRxLanes);
  crossing = cross_alarm(b, lanes, test);
  clocks   = crossing >= 0 ? measure_retrain(b, crossing, test, "slice alarm") : -1;
  if (clocks >= 0) {
    uint32_t alarms = b.apb().rd(PK_REG_ALARMS);
    b.h.check(alarms == (1u << kRxLanes), "%s: ALARMS 0x%05x after the slice crossing", test,
              alarms);
    finish_retrain(b, test);
    check_windows(b, test);
    check_exact(b, test);
  }
  b.h.run(2000);
  check_no_request(b, kTypeRetrain, b.watch.last(kTypeRetrain) ? b.watch.last(kTypeRetrain)->rise + 1 : 0,
                   test, "after the alarms cleared");
  ctrl.config().traffic = false;
  ctrl.drain();
  report_traffic(b, test);
  b.h.finish();
  return b.h.errors();
}

// ============================================================================
// alarm_mid_update
// ============================================================================
// The crossing read is the RD on the DRAM port in the clock the request
// rises, so it was driven CMD_DELAY + 1 clocks before the rise. A RD in every
// clock up to the grant holds the swap until 16 clocks after the last of them
// at this timing, and the lane window crosses 4 clocks before the fall.
int test_alarm_mid_update(const TestArgs& args) {
  const char* test = "alarm_mid_update";
  Bench       b(args);
  bring_up(b);
  const int kAck = 8;
  set_phyupd(b, 256, 64, kAck);
  set_phyupd_time(b, 1024, 16);
  set_monitor(b, 10, 8, 0xFFFF);
  Controller& ctrl          = b.ctrl();
  start_traffic(b);
  const uint32_t kOld       = 0x100000u;
  for (uint32_t i = 0; i < 16; ++i) ctrl.write(kOld + 64u * i, ctrl.random_burst());
  ctrl.drain();
  ctrl.config().grant       = Grant::Late;
  ctrl.config().grant_delay = kAck;
  b.h.run(500);

  const int lane = static_cast<int>(args.seed % kDqLanes);
  inject_errors(b, lane, 7, test);
  b.h.run(50);
  check_windows(b, test);
  b.h.check(b.watch.count(kTypeRetrain) == 0, "%s: retrain before the level", test);

  // Overrides, away from refresh
  const int trfc = b.h.timing().trfc, trefi = b.h.timing().trefi;
  b.h.run_until(
      [&] {
        int64_t since = b.watch.ctrl_refs.empty() ? 0 : b.now() - b.watch.ctrl_refs.back();
        return since > trfc + 20 && since < trefi - 200;
      },
      static_cast<uint64_t>(2 * trefi));
  AfeCodes expect = b.h.codes();
  for (int other : {(lane + 1) % kRxLanes, (lane + 9) % kRxLanes}) {
    LaneRestore s = open_setting(b, other, 8, 4);
    write_shadow(b, other, s);
    apply_codes(expect, other, s);
  }
  b.h.expect_swap(expect);

  int64_t armed = b.now();
  bool    sent  = false;
  ctrl.config().stream_base  = kOld;
  ctrl.config().stream_count = 16;
  ctrl.config().stream       = kOpRd;
  b.inject.read_plan = [&](int64_t, uint32_t, PairPlan& plan) {
    if (sent || !b.h.phyupd_req() || b.h.phyupd_type() != kTypeTrack) return false;
    sent = true;
    plan = illegal_pair(b, lane);
    return true;
  };
  b.apb().wr(PK_REG_CTRL, PK_CTRL_UPDATE_REQ);
  const Request* retrain = wait_rise(b, kTypeRetrain, armed, 3000);
  b.inject.read_plan     = nullptr;
  ctrl.config().stream   = kOpNop;
  const Request* window  = b.watch.last(kTypeTrack);
  int64_t        crossing = b.ref.crossing();
  if (b.h.check(retrain && window && crossing >= 0, "%s: no crossing, window or retrain request",
                test)) {
    b.h.note("%s: window requested %lld, granted %lld, fell %lld; crossing %lld; retrain request "
             "%lld",
             test, static_cast<long long>(window->rise), static_cast<long long>(window->grant),
             static_cast<long long>(window->fall), static_cast<long long>(crossing),
             static_cast<long long>(retrain->rise));
    b.h.check(window->granted() && crossing >= window->grant && crossing < window->fall,
              "%s: crossing at %lld not inside the window %lld to %lld", test,
              static_cast<long long>(crossing), static_cast<long long>(window->grant),
              static_cast<long long>(window->fall));
    b.h.check(b.h.update_swaps() == 1, "%s: window ended without its swap", test);
    b.h.check(retrain->rise > window->fall, "%s: retrain request before the window ended", test);
    int64_t clocks = retrain->rise - crossing;
    b.h.note("%s: crossing to retrain request %lld clocks, window end to request %lld", test,
             static_cast<long long>(clocks), static_cast<long long>(retrain->rise - window->fall));
    b.h.check(clocks <= kRetrainBound, "%s: retrain request %lld clocks after the crossing", test,
              static_cast<long long>(clocks));
    ctrl.config().grant = Grant::Prompt;
    finish_retrain(b, test);
    check_windows(b, test);
  }
  ctrl.config().traffic = false;
  ctrl.drain();
  report_traffic(b, test);
  b.h.finish();
  return b.h.errors();
}

// ============================================================================
// alarm_in_denial
// ============================================================================
// A crossing while a tracking request is denied, then one in the backoff
// after its timeout. A denied retrain request times out and is retried.
int test_alarm_in_denial(const TestArgs& args) {
  const char* test = "alarm_in_denial";
  Bench       b(args);
  bring_up(b);
  const int kTimeout = 1000, kBackoff = 1024, kAck = 4;
  set_phyupd(b, kTimeout, 64, kAck);
  set_phyupd_time(b, kBackoff, 64);
  set_monitor(b, 10, 8, 0xFFFF);
  Controller& ctrl      = b.ctrl();
  ctrl.config().traffic = true;
  ctrl.config().grant   = Grant::Deny;
  b.h.run(500);
  const int lane = static_cast<int>(args.seed % kDqLanes);

  for (int round = 0; round < 2; ++round) {
    const char* what = round == 0 ? "crossing while denied" : "crossing in the backoff";
    int other        = (lane + 4 + round) % kRxLanes;
    write_shadow(b, other, open_setting(b, other, 8, 4));
    size_t index = b.watch.requests.size();
    b.apb().wr(PK_REG_CTRL, PK_CTRL_UPDATE_REQ);
    if (!b.h.check(b.h.run_until([&] { return b.watch.requests.size() > index; }, 3000),
                   "%s: no tracking request", test)) {
      break;
    }
    if (round == 0) {
      b.h.run(200);
    } else {
      b.h.run_until([&] { return b.watch.requests[index].done(); }, kTimeout + 10);
      b.h.run(100);
    }
    const Request& tracking = b.watch.requests[index];
    int64_t        crossing = cross_alarm(b, {lane}, test);
    int64_t        clocks   = crossing >= 0 ? measure_retrain(b, crossing, test, what) : -1;
    if (clocks < 0) break;
    const Request* retrain = b.watch.last(kTypeRetrain);
    b.h.note("%s: %s: tracking request %lld to %lld", test, what,
             static_cast<long long>(tracking.rise), static_cast<long long>(tracking.fall));
    if (round == 0) {
      b.h.check(tracking.done() && tracking.fall - tracking.rise < kTimeout &&
                    tracking.fall >= crossing - 64,
                "%s: tracking request not withdrawn at the crossing", test);
    }
    b.h.check(retrain->rise - tracking.fall < kAck + kBackoff,
              "%s: %s: retrain request %lld clocks after the tracking request fell, backoff not "
              "cut short",
              test, what, static_cast<long long>(retrain->rise - tracking.fall));

    // The retrain request is denied too, then retried
    size_t first = static_cast<size_t>(retrain - b.watch.requests.data());
    bool   again = b.h.run_until(
        [&] {
          return b.watch.requests.size() > first + 1 &&
                 b.watch.requests.back().type == kTypeRetrain;
        },
        kTimeout + kBackoff + 200);
    if (b.h.check(again, "%s: denied retrain request not retried", test)) {
      const Request& denied = b.watch.requests[first];
      const Request& retry  = b.watch.requests.back();
      b.h.note("%s: retrain request %lld withdrawn at %lld, retried at %lld", test,
               static_cast<long long>(denied.rise), static_cast<long long>(denied.fall),
               static_cast<long long>(retry.rise));
      b.h.check(!denied.granted() && denied.fall - denied.rise <= kTimeout + 1,
                "%s: retrain request held %lld clocks without a grant", test,
                static_cast<long long>(denied.fall - denied.rise));
      b.h.check(retry.rise - denied.fall >= kAck && retry.rise - denied.fall <= kAck + kBackoff + 2,
                "%s: retrain retried %lld clocks after its timeout", test,
                static_cast<long long>(retry.rise - denied.fall));
      b.h.check(irq_status(b) & PK_IRQ_UPD_TIMEOUT, "%s: no UPD_TIMEOUT for the retrain", test);
      ctrl.config().grant = Grant::Prompt;
      finish_retrain(b, test);
      ctrl.config().grant = Grant::Deny;
    }
    b.h.run(300);
  }
  ctrl.config().grant   = Grant::Prompt;
  ctrl.config().traffic = false;
  ctrl.drain();
  b.h.check(ctrl.reads_unchecked() == 0, "%s: %llu reads unchecked", test,
            static_cast<unsigned long long>(ctrl.reads_unchecked()));
  report_traffic(b, test);
  b.h.finish();
  return b.h.errors();
}

// ============================================================================
// retrain_window_clear
// ============================================================================
int test_retrain_window_clear(const TestArgs& args) {
  const char* test = "retrain_window_clear";
  Bench       b(args);
  bring_up(b);
  const uint32_t kLevel = 8;
  set_monitor(b, 13, kLevel, 0xFFFF);
  Controller& ctrl      = b.ctrl();
  ctrl.config().traffic = true;
  b.h.run(500);
  const int lane = static_cast<int>(args.seed % kDqLanes);

  int64_t crossing = cross_alarm(b, {lane}, test);
  if (crossing < 0 || measure_retrain(b, crossing, test, "first crossing") < 0) return b.h.errors();
  finish_retrain(b, test);
  int64_t done = b.now();
  check_windows(b, test);
  check_exact(b, test);

  // Errors one short of the level in a window that still spans the old ones
  inject_errors(b, lane, static_cast<int>(kLevel) - 1, test);
  b.h.run(20000);
  check_no_request(b, kTypeRetrain, done, test, "with the old errors cleared from the window");
  check_windows(b, test);
  uint32_t window = b.apb().lane_rd(lane, PK_LN_WINDOW) & 0xFFFFu;
  b.h.check(window == kLevel - 1, "%s: lane %d WINDOW %u, expected %u", test, lane, window,
            kLevel - 1);

  // One more crosses again
  crossing = cross_alarm(b, {lane}, test);
  if (crossing >= 0 && measure_retrain(b, crossing, test, "second crossing") >= 0) {
    finish_retrain(b, test);
    check_windows(b, test);
  }
  check_exact(b, test);
  ctrl.config().traffic = false;
  ctrl.drain();
  report_traffic(b, test);
  b.h.finish();
  return b.h.errors();
}

// ============================================================================
// dead_lane_alarm
// ============================================================================
// A lane closed before training is marked dead. Its errors are counted but
// feed no alarm over a long run, and a healthy lane still raises a retrain.
constexpr uint64_t kDeadSoak = 150000;

int test_dead_lane_alarm(const TestArgs& args) {
  const char* test = "dead_lane_alarm";
  Bench       b(args);
  const int   dead = 1 + static_cast<int>(args.seed % 14);
  b.h.channel().set_closed(dead, true);
  b.h.reset();
  b.h.program_timing();
  b.h.disable_tracking();
  b.apb().wr(PK_REG_IRQ_ENABLE, kIrqAll);
  if (!b.h.train(test, kTrainWatchdog, kTrainClocks)) return b.h.errors();
  uint32_t dead_mask = b.apb().rd(PK_REG_LANE_DEAD);
  b.h.note("%s: lane %d closed, LANE_DEAD 0x%05x", test, dead, dead_mask);
  if (!b.h.check(dead_mask == (1u << dead), "%s: LANE_DEAD 0x%05x, lane %d closed", test, dead_mask,
                 dead)) {
    return b.h.errors();
  }

  b.h.set_eye_mask(1u << dead);
  b.inject.ignore_lanes = 1u << dead;
  b.ref.set_dead(1u << dead);
  set_monitor(b, 10, 64, 256);
  clear_irq(b);
  Controller& ctrl      = b.ctrl();
  ctrl.config().traffic = true;
  int64_t start = b.now();
  for (uint64_t run = 0; run < kDeadSoak; run += 10000) {
    b.h.run(10000);
    uint32_t alarms = b.apb().rd(PK_REG_ALARMS);
    b.h.check(alarms == 0, "%s: ALARMS 0x%05x with only the dead lane failing", test, alarms);
  }
  uint32_t illegal = b.apb().lane_rd(dead, PK_LN_ILLEGAL);
  uint32_t window  = b.apb().lane_rd(dead, PK_LN_WINDOW) & 0xFFFFu;
  uint32_t slice   = b.apb().rd(PK_REG_SLICE_WINDOW) & 0xFFFFu;
  uint32_t irq     = irq_status(b);
  b.h.note("%s: %llu clocks of traffic, dead lane ILLEGAL %u, WINDOW %u, SLICE_WINDOW %u", test,
           static_cast<unsigned long long>(kDeadSoak), illegal, window, slice);
  b.h.check(illegal > 1000 && window > 64, "%s: dead lane errors not counted", test);
  b.h.check(!(irq & (PK_IRQ_ALARM | PK_IRQ_ESCALATION)), "%s: IRQ_STATUS 0x%03x", test, irq);
  b.h.check(retrain_state(b) == 0, "%s: retrain state %d", test, retrain_state(b));
  check_no_request(b, kTypeRetrain, start, test, "with only the dead lane failing");

  // A healthy lane of the other byte group
  int healthy = dead < kGroupDq ? 12 : 3;
  int64_t crossing = cross_alarm(b, {healthy}, test);
  if (crossing >= 0 && measure_retrain(b, crossing, test, "healthy lane") >= 0) {
    uint32_t alarms = b.apb().rd(PK_REG_ALARMS);
    b.h.check(alarms == (1u << healthy), "%s: ALARMS 0x%05x after the lane %d crossing", test,
              alarms, healthy);
    finish_retrain(b, test);
  }
  ctrl.config().traffic = false;
  ctrl.drain();
  report_traffic(b, test);
  b.h.finish();
  return b.h.errors();
}

// ============================================================================
// escalation_long_retrain
// ============================================================================
// A lane whose reads carry illegal pairs whenever the controller has the
// link, so every retrain trains clean and the errors return after it. A
// retrain lasts many alarm windows. The monitor reference and the
// escalation model run in every clock on the reference's alarms, the
// controller's burst results and the retrain handshake of the ports, and the
// slice's retrain requests, interrupt and retrain state are recorded beside
// them.
class EscalationWatch {
 public:
  struct Crossing {
    int64_t                  clock;
    tlm::Escalation::Outcome outcome;
    int                      count;   // retrain count it found
    int64_t                  margin;  // clocks to the nearest all-clear that mattered
    bool                     first;   // its burst ended the wait for traffic
  };

  EscalationWatch(Bench& b, int limit, int bucket_log2)
      : model(limit), b_(b), slack_((int64_t(1) << bucket_log2) + 16), log2_(bucket_log2) {
    b.h.add_monitor([this] { step(); });
  }

  tlm::Escalation                      model;
  std::vector<Crossing>                crossings;
  std::vector<int64_t>                 clears;  // all-clears that cleared a count or a stop
  std::vector<std::pair<int64_t, int>> states;  // model state changes
  std::vector<int64_t>                 requests;  // slice retrain requests
  std::vector<int64_t>                 grants;
  std::vector<int64_t>                 dones;  // seq_retrain_done, the clock before the fall
  int64_t                              stop     = -1;
  int64_t                              lifted   = -1;  // first all-clear after the stop
  int64_t                              irq_rise = -1;

  int64_t slack() const { return slack_; }

  // A slice retrain request that the model has not asked for within 16
  // clocks, or a retrain that the model asked for and the slice has not
  // requested within the bound
  bool diverged(int64_t clock) const {
    size_t asked = retrains_asked();
    if (requests.size() > asked) return clock - requests.back() > 16;
    if (asked > requests.size()) return clock - last_asked() > kRetrainBound;
    return false;
  }
  size_t retrains_asked() const {
    size_t n = 0;
    for (const auto& c : crossings) n += c.outcome == tlm::Escalation::kRetrain ? 1 : 0;
    return n;
  }
  int64_t last_asked() const {
    for (auto it = crossings.rbegin(); it != crossings.rend(); ++it) {
      if (it->outcome == tlm::Escalation::kRetrain) return it->clock;
    }
    return -1;
  }
  // Model state over a span of clocks, or -1 where it changed inside it
  int stable_state(int64_t from, int64_t to) const {
    int state = 0;
    for (const auto& change : states) {
      if (change.first > to) break;
      if (change.first > from) return -1;
      state = change.second;
    }
    return state;
  }

 private:
  void step();
  void judge(int64_t clock);

  Bench&              b_;
  int64_t             slack_;
  int                 log2_;
  std::deque<int64_t> crc_words_;  // clocks at which WR CRC words are taken in
  bool                req_q_     = false;
  bool                granted_   = false;
  bool                wanted_q_  = false;
  bool                waiting_q_ = false;
  int                 quiet_q_   = 0;
  int                 state_q_   = 0;
};

void EscalationWatch::step() {
  if (b_.h.in_reset()) {
    req_q_ = granted_ = wanted_q_ = false;
    crc_words_.clear();
    return;
  }
  Vpk_slice&    top   = b_.h.dut();
  const int64_t clock = b_.now();
  const bool    req   = b_.h.phyupd_req();
  const bool    init  = b_.h.init_complete();

  // Retrain handshake
  if (req && !req_q_ && b_.h.phyupd_type() == kTypeRetrain) requests.push_back(clock);
  if (req && top.dfi_phyupd_ack && !granted_ && b_.h.phyupd_type() == kTypeRetrain) {
    granted_ = true;
    grants.push_back(clock);
    model.grant();
  }
  if (!req && req_q_ && granted_) {
    granted_ = false;
    dones.push_back(clock - 1);
    model.done();
    b_.ref.clear_windows(clock - 1);
  }
  req_q_ = req;

  // Burst results that the read hook does not see
  if (top.dram_cmd_valid && top.dram_cmd_op == kOpWr) {
    crc_words_.push_back(b_.inject.write_event(clock));
  }
  while (!crc_words_.empty() && crc_words_.front() <= clock) {
    b_.ref.traffic(crc_words_.front());
    crc_words_.pop_front();
  }

  // Monitor reference and model
  if (!init) b_.ref.wait_for_traffic();
  b_.ref.advance(clock);
  const tlm::Monitor& window = b_.ref.window();
  const bool          wanted = init && window.retrain_wanted();
  if (wanted && !wanted_q_) judge(clock);
  wanted_q_ = wanted;
  if (window.all_clear() && model.all_clear()) {
    clears.push_back(clock);
    if (stop >= 0 && lifted < 0) lifted = clock;
  }
  quiet_q_   = window.quiet();
  waiting_q_ = window.waiting();
  if (model.state() != state_q_) {
    states.push_back({clock, model.state()});
    state_q_ = model.state();
  }

  // The interrupt pin carries ESCALATION alone
  if (b_.h.irq() && irq_rise < 0) irq_rise = clock;
}

// An all-clear near the crossing decides it only where the count or a stop
// is there to clear. The bucket phase is not measured here, so each such
// all-clear must lie a bucket and 16 clocks away. A crossing whose burst is
// the first result after a retrain needs no margin ahead, because that burst
// ends the wait and raises the alarm within a few clocks.
void EscalationWatch::judge(int64_t clock) {
  const int     count  = model.count();
  const bool    first  = waiting_q_;
  int64_t       margin = clears.empty() ? INT64_MAX : clock - clears.back();
  const int64_t ahead  = (int64_t(tlm::Monitor::kBuckets) - quiet_q_) << log2_;
  if ((count > 0 || model.stopped()) && !first) margin = std::min(margin, ahead);

  tlm::Escalation::Outcome outcome = model.crossing();
  if (outcome == tlm::Escalation::kIgnored) return;
  if (outcome == tlm::Escalation::kStop) stop = clock;
  crossings.push_back({clock, outcome, count, margin, first});
}

// First written address of the controller's range
uint32_t written_address(Bench& b) {
  for (uint32_t slot = 0; slot < 256; ++slot) {
    if (b.ctrl().written(slot * 64u)) return slot * 64u;
  }
  return 0;
}

int run_escalation_long_retrain(const TestArgs& args, int bucket_log2, const char* test) {
  const int       kLimit  = 2;
  const uint32_t  kLevel  = 4;
  const double    kRate   = 0.25;  // five pairs of every read burst
  const int64_t   kSoak   = 20000;
  const int64_t   kSample = 256;
  const int       lane    = static_cast<int>(args.seed % kDqLanes);
  const LineCode& code    = LineCode::shared();
  Bench           b(args);
  EscalationWatch watch(b, kLimit, bucket_log2);
  b.h.channel().set_pair_errors(lane, kRate, code.illegal_first(), code.illegal_second());

  // Every read goes to the monitor reference as a burst result, and one with
  // replaced pairs as the slice decodes it. The other lanes are compared
  // with written data.
  b.inject.ignore_lanes = 1u << lane;
  auto compare          = b.ctrl().read_hook;
  b.ctrl().read_hook    = [&b, lane, compare](const ReadReturn& ret) {
    b.ref.traffic(ret.clock);
    int64_t  first_ui = 40 * (ret.dram_clock + b.h.timing().rl);
    uint32_t mask     = b.h.channel().replaced_pairs(lane, first_ui);
    if (mask) {
      const LineCode& table = LineCode::shared();
      Burst data = ret.known ? ret.expected : b.h.dram().read_memory(ret.addr);
      std::array<Symbols, kRxLanes> rx = tlm::read_symbols(data);
      for (int pair = 0; pair < kPairs; ++pair) {
        if (!((mask >> pair) & 1u)) continue;
        rx[lane][2 * pair]     = table.illegal_first();
        rx[lane][2 * pair + 1] = table.illegal_second();
      }
      b.ref.read_errors(tlm::decode_burst(rx), ret.clock);
    }
    return compare(ret);
  };

  // Bring-up by restore, with the errors from dfi_init_complete on
  b.h.reset();
  b.h.program_timing();
  b.h.disable_tracking();
  b.apb().wr(PK_REG_RETRAIN, kLimit);
  set_monitor(b, bucket_log2, kLevel, 0xFFFF);
  b.apb().wr(PK_REG_IRQ_ENABLE, PK_IRQ_ESCALATION);
  b.h.restore_analytic();
  Controller& ctrl            = b.ctrl();
  ctrl.config().refresh_first = true;
  ctrl.config().traffic       = true;
  b.h.note("%s: BUCKET_LOG2 %d, RETRAIN_LIMIT %d, lane %d, LANE_ALARM %u, pair error rate %.2f",
           test, bucket_log2, kLimit, lane, kLevel, kRate);

  // --------------------------------------------------------------------------
  // Retrains up to a stop, and the stop while it holds
  // --------------------------------------------------------------------------
  // As each retrain ends, LATENCY is read and a lone RD is queued, after the
  // REF that the controller issues first when it gets the link back. A WR's
  // CRC word comes back RL - WL - WCRCL clocks ahead of the data of a RD
  // issued with it, so random traffic resumes only that many clocks and one
  // more after the RD. The failing lane's result is thus the first after the
  // retrain, and it crosses the alarm level.
  std::vector<std::pair<int64_t, int>> samples;  // STATUS.RETRAIN
  const int64_t end              = b.now() + (kLimit + 2) * 60000 + kSoak;
  size_t        seen             = 0;
  int64_t       next             = b.now() + kSample;
  int64_t       stopped          = -1;
  uint64_t      compared_at_stop = 0;
  bool          parted           = false;
  while (b.now() < end) {
    b.h.run_until(
        [&] {
          return watch.dones.size() != seen || b.now() >= next || watch.diverged(b.now()) ||
                 watch.lifted >= 0;
        },
        static_cast<uint64_t>(end - b.now()));
    if (watch.dones.size() != seen) {
      seen                  = watch.dones.size();
      ctrl.config().traffic = false;
      const uint64_t reads  = ctrl.reads();
      ctrl.read(written_address(b));
      b.h.read_latency();
      uint32_t dead = b.apb().rd(PK_REG_LANE_DEAD);
      b.h.note("%s: retrain %zu granted at %lld, done at %lld", test, seen,
               static_cast<long long>(watch.grants[seen - 1]),
               static_cast<long long>(watch.dones[seen - 1]));
      b.h.check(dead == 0, "%s: LANE_DEAD 0x%05x after retrain %zu", test, dead, seen);
      bool issued = b.h.run_until([&] { return ctrl.reads() > reads; }, 2000);
      b.h.check(issued, "%s: no RD within 2,000 clocks of retrain %zu", test, seen);
      const SliceTiming& timing = b.h.timing();
      b.h.run(static_cast<uint64_t>(std::max(0, timing.rl - timing.wl - timing.wcrcl) + 1));
      ctrl.config().traffic = true;
    }
    if (b.now() >= next) {
      samples.push_back({b.now(), retrain_state(b)});
      next = b.now() + kSample;
    }
    if (watch.diverged(b.now())) {
      b.h.fail("%s: slice and model part at %lld, %zu retrain requests, %zu asked for, model "
               "state %d",
               test, static_cast<long long>(b.now()), watch.requests.size(),
               watch.retrains_asked(), watch.model.state());
      parted = true;
      break;
    }
    if (watch.stop >= 0 && stopped < 0) {
      stopped          = watch.stop;
      compared_at_stop = b.inject.reads_compared;
    }
    if (stopped >= 0 && b.now() >= stopped + kSoak) break;
    if (watch.lifted >= 0 || watch.grants.size() > static_cast<size_t>(kLimit)) break;
  }

  // An all-clear that lifts the stop is tied to no port event, so the run is
  // judged up to a bucket and 16 clocks before it
  const int64_t  judged_to = watch.lifted >= 0 ? watch.lifted - watch.slack() : b.now();
  const uint32_t irq       = irq_status(b);
  const int      state     = retrain_state(b);
  const uint64_t compared  = b.inject.reads_compared;

  // --------------------------------------------------------------------------
  // Slice against the model
  // --------------------------------------------------------------------------
  for (const auto& c : watch.crossings) {
    if (c.clock > judged_to) break;
    const char* what = c.outcome == tlm::Escalation::kStop ? "stop" : "retrain";
    const char* how  = c.first ? ", first burst after a retrain" : "";
    if (c.margin == INT64_MAX) {
      b.h.note("%s: crossing at %lld, count %d: %s%s", test, static_cast<long long>(c.clock),
               c.count, what, how);
    } else {
      b.h.note("%s: crossing at %lld, count %d: %s%s, all-clear %lld clocks away", test,
               static_cast<long long>(c.clock), c.count, what, how,
               static_cast<long long>(c.margin));
    }
    b.h.check(c.margin >= watch.slack(),
              "%s: model undecided at the crossing of %lld, an all-clear %lld clocks away", test,
              static_cast<long long>(c.clock), static_cast<long long>(c.margin));
  }

  // Each retrain the model asked for, and no other
  std::vector<int64_t> asked;
  for (const auto& c : watch.crossings) {
    if (c.outcome == tlm::Escalation::kRetrain && c.clock <= judged_to) asked.push_back(c.clock);
  }
  std::vector<int64_t> requested;
  for (int64_t rise : watch.requests) {
    if (rise <= judged_to) requested.push_back(rise);
  }
  for (size_t n = 0; n < std::max(asked.size(), requested.size()); ++n) {
    if (n >= requested.size()) {
      b.h.check(judged_to - asked[n] <= kRetrainBound,
                "%s: model retrain %zu of the crossing at %lld never requested", test, n + 1,
                static_cast<long long>(asked[n]));
      continue;
    }
    if (n >= asked.size()) {
      b.h.fail("%s: retrain request %zu at %lld, which the model did not ask for", test, n + 1,
               static_cast<long long>(requested[n]));
      continue;
    }
    int64_t delay = requested[n] - asked[n];
    b.h.check(delay >= -16 && delay <= kRetrainBound,
              "%s: retrain request %zu at %lld, %lld clocks from the model's crossing", test, n + 1,
              static_cast<long long>(requested[n]), static_cast<long long>(delay));
  }

  // Escalation after exactly RETRAIN_LIMIT retrains, its interrupt, and the
  // other lanes served while it holds
  int before = 0;
  for (int64_t grant : watch.grants) before += (watch.stop < 0 || grant < watch.stop) ? 1 : 0;
  b.h.note("%s: model stop at %lld after %d retrains, lifted at %lld, irq at %lld, IRQ_STATUS "
           "0x%03x, retrain state %d",
           test, static_cast<long long>(watch.stop), before, static_cast<long long>(watch.lifted),
           static_cast<long long>(watch.irq_rise), irq, state);
  if (b.h.check(watch.stop >= 0, "%s: the model never stopped escalation", test)) {
    b.h.check(before == kLimit, "%s: %d retrains before escalation stopped, RETRAIN_LIMIT %d", test,
              before, kLimit);
    b.h.check(watch.irq_rise >= watch.stop - 16 && watch.irq_rise <= watch.stop + 64,
              "%s: irq rose at %lld, escalation stopped at %lld", test,
              static_cast<long long>(watch.irq_rise), static_cast<long long>(watch.stop));
    b.h.check(irq & PK_IRQ_ESCALATION, "%s: IRQ_STATUS 0x%03x without ESCALATION", test, irq);
    const int64_t held = (watch.lifted >= 0 ? watch.lifted : judged_to) - watch.stop;
    b.h.note("%s: stop held %lld clocks in the model, %llu reads of the other lanes checked in it",
             test, static_cast<long long>(held),
             static_cast<unsigned long long>(compared - compared_at_stop));
    if (!parted) {
      b.h.check(held >= kSoak || watch.lifted >= 0, "%s: run ended %lld clocks after the stop",
                test, static_cast<long long>(held));
      b.h.check(compared - compared_at_stop >= static_cast<uint64_t>(held / 50),
                "%s: %llu reads of the other lanes checked in %lld clocks of the stop", test,
                static_cast<unsigned long long>(compared - compared_at_stop),
                static_cast<long long>(held));
    }
  } else {
    b.h.check(watch.irq_rise < 0, "%s: irq rose at %lld with escalation running in the model", test,
              static_cast<long long>(watch.irq_rise));
  }
  if (watch.lifted < 0) {
    int want_state = watch.stable_state(judged_to - 32, judged_to);
    b.h.check(want_state < 0 || state == want_state, "%s: retrain state %d at the end, model %d",
              test, state, want_state);
  }

  int sampled = 0;
  for (const auto& sample : samples) {
    int want = watch.stable_state(sample.first - 32, sample.first + 32);
    if (want < 0 || sample.first + 32 > judged_to) continue;
    ++sampled;
    b.h.check(sample.second == want, "%s: retrain state %d at %lld, model %d", test, sample.second,
              static_cast<long long>(sample.first), want);
  }
  b.h.note("%s: %d retrain state samples against the model, %llu reads of the other lanes checked",
           test, sampled, static_cast<unsigned long long>(compared));

  // --------------------------------------------------------------------------
  // Errors off, link drained, exact counters against the reference
  // --------------------------------------------------------------------------
  b.h.channel().set_pair_errors(lane, 0.0, code.illegal_first(), code.illegal_second());
  b.h.run(64);
  if (watch.grants.size() > watch.dones.size()) {
    bool done = b.h.run_until([&] { return watch.dones.size() == watch.grants.size(); }, 60000);
    b.h.check(done, "%s: last retrain not finished", test);
    b.h.read_latency();
  }
  ctrl.config().traffic = false;
  ctrl.drain();
  check_exact(b, test);
  uint64_t replaced = b.h.channel().pairs_replaced(lane);
  b.h.check(replaced == b.ref.exact().illegal_count(lane),
            "%s: channel replaced %llu pairs on lane %d, reference counted %u", test,
            static_cast<unsigned long long>(replaced), lane, b.ref.exact().illegal_count(lane));
  b.h.check(b.watch.stray_acks.empty(), "%s: %zu stray acknowledges", test,
            b.watch.stray_acks.size());
  report_traffic(b, test);
  b.h.finish();
  return b.h.errors();
}

int test_escalation_long_retrain_log0(const TestArgs& args) {
  return run_escalation_long_retrain(args, 0, "escalation_long_retrain_log0");
}

int test_escalation_long_retrain_log9(const TestArgs& args) {
  return run_escalation_long_retrain(args, 9, "escalation_long_retrain_log9");
}

// ============================================================================
// escalation
// ============================================================================
// A lane that keeps failing after every retrain. The window is longer than a
// retrain, so no clear interval falls between them.
int test_escalation(const TestArgs& args) {
  const char* test = "escalation";
  Bench       b(args);
  bring_up(b);
  const int kLimit = 2, kLog2 = 11;
  b.apb().wr(PK_REG_RETRAIN, kLimit);
  set_monitor(b, kLog2, 4, 0xFFFF);
  const int64_t window = int64_t(16) << kLog2;
  Controller&   ctrl   = b.ctrl();
  ctrl.config().traffic = true;
  b.h.run(500);
  clear_irq(b);
  const int lane = static_cast<int>(args.seed % kDqLanes);

  bool broken        = true;
  b.inject.read_plan = [&](int64_t, uint32_t, PairPlan& plan) {
    if (!broken) return false;
    plan = illegal_pair(b, lane);
    return true;
  };

  // Retrains up to the limit
  for (int n = 0; n < kLimit; ++n) {
    const Request* r = wait_rise(b, kTypeRetrain, b.now(), 4000);
    if (!b.h.check(r != nullptr, "%s: no retrain request %d", test, n + 1)) return b.h.errors();
    if (b.ref.crossing() >= 0) {
      b.h.note("%s: retrain %d requested %lld clocks after the crossing", test, n + 1,
               static_cast<long long>(r->rise - b.ref.crossing()));
    }
    finish_retrain(b, test);
  }

  // The next crossing stops escalation
  bool crossed = b.h.run_until([&] { return b.ref.crossing() >= 0; }, 4000);
  b.h.check(crossed, "%s: no crossing after retrain %d", test, kLimit);
  int64_t stopped = b.ref.crossing();
  b.h.run(2000);
  check_no_request(b, kTypeRetrain, stopped - 64, test, "after escalation stopped");
  uint32_t irq   = irq_status(b);
  int      state = retrain_state(b);
  b.h.note("%s: crossing %d at %lld, IRQ_STATUS 0x%03x, retrain state %d", test, kLimit + 1,
           static_cast<long long>(stopped), irq, state);
  b.h.check(irq & PK_IRQ_ESCALATION, "%s: no ESCALATION interrupt", test);
  b.h.check(state == 3, "%s: retrain state %d, escalation stopped is 3", test, state);
  int granted = 0;
  for (const auto& r : b.watch.requests) granted += (r.type == kTypeRetrain && r.granted()) ? 1 : 0;
  b.h.check(granted == kLimit, "%s: %d retrains before escalation stopped, RETRAIN_LIMIT %d", test,
            granted, kLimit);

  // Recovery: escalation restarts once the alarm has been clear for a window
  broken = false;
  b.h.run_until([&] { return b.inject.idle(); }, 400);
  int64_t last_error = b.now();
  int64_t clear_at = -1, restart_at = -1;
  clear_irq(b);
  while (b.now() < last_error + 3 * window) {
    b.h.run(256);
    uint32_t alarms = b.apb().rd(PK_REG_ALARMS);
    int      now    = retrain_state(b);
    if (alarms == 0 && clear_at < 0) clear_at = b.now();
    if (now == 0) {
      restart_at = b.now();
      break;
    }
    b.h.check(now == 3, "%s: retrain state %d while stopped", test, now);
  }
  b.h.note("%s: last error %lld, alarm clear by %lld, escalation restarted by %lld (window %lld)",
           test, static_cast<long long>(last_error), static_cast<long long>(clear_at),
           static_cast<long long>(restart_at), static_cast<long long>(window));
  b.h.check(restart_at >= 0, "%s: escalation not restarted within three windows", test);
  if (restart_at >= 0 && clear_at >= 0) {
    b.h.check(restart_at >= clear_at - 600 && restart_at <= clear_at + window + 600,
              "%s: escalation restarted %lld clocks after the alarm cleared, window %lld", test,
              static_cast<long long>(restart_at - clear_at), static_cast<long long>(window));
  }
  b.h.check(!(irq_status(b) & PK_IRQ_ESCALATION), "%s: ESCALATION raised again", test);
  b.ref.clear_windows(b.now());

  // A new crossing gets a retrain
  int64_t crossing = cross_alarm(b, {lane}, test);
  if (crossing >= 0 && measure_retrain(b, crossing, test, "after the restart") >= 0) {
    finish_retrain(b, test);
  }
  b.inject.read_plan    = nullptr;
  ctrl.config().traffic = false;
  ctrl.drain();
  report_traffic(b, test);
  b.h.finish();
  return b.h.errors();
}

// ============================================================================
// escalation_idle_link
// ============================================================================
// A lane fails, is retrained and fails again, with no controller burst for
// several windows after the retrain. The quiet count waits for the first
// burst, so the count of one retrain is kept over the idle spell and the
// second crossing stops escalation at RETRAIN_LIMIT 1. The retrain also
// outlasts many windows of 256 clocks.
int test_escalation_idle_link(const TestArgs& args) {
  const char* test = "escalation_idle_link";
  Bench       b(args);
  bring_up(b);
  const int     kLimit = 1, kLog2 = 4, kIdleWindows = 8;
  const int64_t window = int64_t(16) << kLog2;
  b.apb().wr(PK_REG_RETRAIN, kLimit);
  set_monitor(b, kLog2, 4, 0xFFFF);
  Controller& ctrl      = b.ctrl();
  ctrl.config().traffic = true;
  b.h.run(500);
  clear_irq(b);
  const int lane = static_cast<int>(args.seed % kDqLanes);

  // First crossing, traffic stopped before the retrain is granted
  int64_t crossing = cross_alarm(b, {lane}, test);
  if (crossing < 0 || measure_retrain(b, crossing, test, "first crossing") < 0) {
    return b.h.errors();
  }
  ctrl.config().traffic = false;
  if (!finish_retrain(b, test)) return b.h.errors();
  const Request* retrain = b.watch.last(kTypeRetrain);
  b.h.note("%s: retrain of %lld clocks, window %lld clocks", test,
           static_cast<long long>(retrain->fall - retrain->grant), static_cast<long long>(window));

  // Idle link: no burst, so no all-clear and no retrain state change
  const uint64_t reads  = ctrl.reads();
  const uint64_t writes = ctrl.writes();
  b.h.run(static_cast<uint64_t>(kIdleWindows * window));
  b.h.check(ctrl.reads() == reads && ctrl.writes() == writes, "%s: controller burst while idle",
            test);
  b.h.check(retrain_state(b) == 0, "%s: retrain state %d while idle", test, retrain_state(b));

  // The lane fails again on the first reads: escalation stops. The errors
  // end at the crossing, so the state is read well inside one window.
  clear_irq(b);
  ctrl.config().traffic = true;
  int64_t second        = cross_alarm(b, {lane}, test);
  if (second < 0) return b.h.errors();
  b.h.run(static_cast<uint64_t>(window / 4));
  check_no_request(b, kTypeRetrain, second - 64, test, "after the second crossing");
  uint32_t irq   = irq_status(b);
  int      state = retrain_state(b);
  b.h.note("%s: second crossing at %lld, %lld clocks after the retrain, IRQ_STATUS 0x%03x, "
           "retrain state %d",
           test, static_cast<long long>(second), static_cast<long long>(second - retrain->fall),
           irq, state);
  b.h.check(irq & PK_IRQ_ESCALATION, "%s: no ESCALATION interrupt, count cleared while idle",
            test);
  b.h.check(state == 3, "%s: retrain state %d, escalation stopped is 3", test, state);

  // Clean traffic restarts escalation once the alarm has cleared
  b.h.run_until([&] { return b.inject.idle(); }, 400);
  int64_t last_error = b.now();
  int64_t restart_at = -1;
  while (b.now() < last_error + 4 * window) {
    b.h.run(16);
    if (retrain_state(b) == 0) {
      restart_at = b.now();
      break;
    }
  }
  b.h.note("%s: errors ended at %lld, escalation restarted by %lld", test,
           static_cast<long long>(last_error), static_cast<long long>(restart_at));
  b.h.check(restart_at >= 0, "%s: escalation not restarted within four windows of the errors",
            test);
  ctrl.config().traffic = false;
  ctrl.drain();
  report_traffic(b, test);
  b.h.finish();
  return b.h.errors();
}

// Live settings of every lane from the registers
std::array<LaneRestore, kRxLanes> read_live(Bench& b) {
  std::array<LaneRestore, kRxLanes> lanes{};
  for (int lane = 0; lane < kRxLanes; ++lane) {
    uint32_t rx = b.apb().lane_rd(lane, PK_LN_LIVE_RX);
    lanes[lane].read_phase  = static_cast<int>(PK_LN_RX_PHASE(rx));
    lanes[lane].upper       = static_cast<int>(PK_LN_RX_UPPER(rx));
    lanes[lane].lower       = static_cast<int>(PK_LN_RX_LOWER(rx));
    lanes[lane].write_phase =
        lane < kTxLanes ? static_cast<int>(PK_LN_TX_PHASE(b.apb().lane_rd(lane, PK_LN_LIVE_TX))) : 0;
  }
  return lanes;
}

// ============================================================================
// rollback_once
// ============================================================================
// A bad override is swapped in, rolled back in the first refresh gap after the
// swap, and never swapped in again. The tracker verifies against a baseline
// it measures with probes sized from the trained eye edges, which a restore
// does not load, so this test trains first and leaves tracking on. The alarm
// is off so that the errors of the bad setting start no retrain.
bool lane_codes_equal(const AfeCodes& a, const AfeCodes& b, int lane, bool write) {
  return write ? a.tx_equal(b, lane) : a.rx_equal(b, lane);
}

int test_rollback_once(const TestArgs& args) {
  const char* test = "rollback_once";
  Bench       b(args);
  b.h.reset();
  b.h.program_timing();
  b.apb().wr(PK_REG_IRQ_ENABLE, kIrqAll);
  if (!b.h.train(test, kTrainWatchdog, kTrainClocks)) return b.h.errors();
  set_phyupd_time(b, 1024, 16);
  set_monitor(b, 10, 64, 256, false);
  Controller& ctrl      = b.ctrl();
  ctrl.config().traffic = true;
  b.h.run(500);
  const int trfc = b.h.timing().trfc, trefi = b.h.timing().trefi;
  int       rollbacks = 0;
  int       watched   = -1;
  bool      watch_tx  = false;
  int64_t   returned  = -1;
  AfeCodes  rejected;
  b.h.add_monitor([&] {
    if (watched >= 0 && returned < 0 && lane_codes_equal(b.h.codes(), rejected, watched, watch_tx)) {
      returned = static_cast<int64_t>(b.h.now());
    }
  });

  for (int round = 0; round < 2; ++round) {
    const bool  write = round == 1;
    const int   lane  = static_cast<int>((args.seed + 5 * round) % (write ? kTxLanes : kRxLanes));
    const char* what  = write ? "write phase" : "upper threshold";

    // Override, away from refresh
    b.h.run_until(
        [&] {
          int64_t since = b.watch.ctrl_refs.empty() ? 0 : b.now() - b.watch.ctrl_refs.back();
          return since > trfc + 40 && since < trefi - 300 && !b.h.phyupd_req();
        },
        static_cast<uint64_t>(4 * trefi));
    LaneRestore old = read_live(b)[lane];
    LaneRestore bad = old;
    if (write) bad.write_phase = old.write_phase + 32;
    else bad.upper = std::min(127, old.upper + 32);
    if (!b.h.check(!lane_open(b, lane, bad), "%s: lane %d %s override still inside the eye", test,
                   lane, what)) {
      continue;
    }
    clear_irq(b);
    AfeCodes before = b.h.codes(), expect = b.h.codes();
    apply_codes(expect, lane, bad);
    write_shadow(b, lane, bad);
    size_t index = b.watch.requests.size();
    b.apb().wr(PK_REG_CTRL, PK_CTRL_UPDATE_REQ);
    bool swapped = b.h.run_until(
        [&] {
          return b.watch.requests.size() > index && b.watch.requests[index].done() &&
                 lane_codes_equal(b.h.codes(), expect, lane, write);
        },
        3000);
    if (!b.h.check(swapped, "%s: %s override of lane %d not swapped in", test, what, lane)) continue;
    int64_t swap = b.now();

    // Rolled back inside the first gap after the swap
    wait_gap_end(b, swap, static_cast<uint64_t>(2 * trefi));
    int64_t ref = ref_after(b, swap);
    b.h.run(16);
    int64_t back = -1;
    for (const auto& change : b.watch.changes) {
      bool mine = write ? ((change.tx >> lane) & 1u) : ((change.rx >> lane) & 1u);
      if (change.clock > swap && mine) {
        back = change.clock;
        break;
      }
    }
    b.h.note("%s: lane %d %s %d swapped in by %lld, gap from %lld, first change after it at %lld",
             test, lane, what, write ? bad.write_phase : bad.upper, static_cast<long long>(swap),
             static_cast<long long>(ref), static_cast<long long>(back));
    b.h.check(back > ref && back <= ref + trfc,
              "%s: %s of lane %d not rolled back inside the gap %lld to %lld", test, what, lane,
              static_cast<long long>(ref), static_cast<long long>(ref + trfc));
    b.h.check(lane_codes_equal(b.h.codes(), before, lane, write),
              "%s: lane %d AFE codes after the %s rollback are not the pre-swap codes", test, lane,
              what);
    check_lane_regs(b, lane, old, &old, &old, test);
    uint32_t irq = irq_status(b);
    b.h.check(irq & PK_IRQ_ROLLBACK, "%s: no ROLLBACK interrupt (0x%03x)", test, irq);
    rollbacks += (irq & PK_IRQ_ROLLBACK) ? 1 : 0;
    if (back < 0) continue;

    // Never swapped in again, though the tracker may move the lane
    returned = -1;
    watched  = lane;
    watch_tx = write;
    rejected = expect;
    b.h.run(static_cast<uint64_t>(6 * trefi));
    watched = -1;
    b.h.check(returned < 0, "%s: lane %d AFE codes back at the rejected %s in clock %lld", test,
              lane, what, static_cast<long long>(returned));
    LaneRestore now = read_live(b)[lane];
    uint32_t    shadow_rx = b.apb().lane_rd(lane, PK_LN_SHADOW_RX);
    b.h.check(write ? now.write_phase != bad.write_phase : now.upper != bad.upper,
              "%s: lane %d %s back at the rejected value", test, lane, what);
    b.h.check(write || PK_LN_RX_UPPER(shadow_rx) != static_cast<uint32_t>(bad.upper),
              "%s: lane %d shadow holds the rejected upper threshold", test, lane);
  }
  b.h.check(rollbacks == 2, "%s: %d of 2 overrides rolled back", test, rollbacks);
  ctrl.config().traffic = false;
  ctrl.drain();
  report_traffic(b, test);
  b.h.finish();
  return b.h.errors();
}

// ============================================================================
// retrain_refresh
// ============================================================================
// Retrains under traffic at three refresh intervals. The controller keeps a
// RD or WR queued with its own refresh held back, so its first command after
// the request falls is that burst, at the first legal clock.
int test_retrain_refresh(const TestArgs& args) {
  const char* test = "retrain_refresh";
  Bench       b(args);
  bring_up(b);
  Controller& ctrl      = b.ctrl();
  ctrl.config().traffic = true;
  b.h.run(500);
  const int trefis[] = {1024, 613, 397};

  for (int round = 0; round < 3; ++round) {
    SliceTiming& timing = b.h.timing();
    size_t       refs   = b.watch.ctrl_refs.size();
    b.h.run_until([&] { return b.watch.ctrl_refs.size() > refs; }, 2000);
    timing.trefi = trefis[round];
    b.h.program_timing();

    // Data written before the retrain
    const uint32_t base = 0x200000u + 0x10000u * static_cast<uint32_t>(round);
    for (uint32_t i = 0; i < 32; ++i) ctrl.write(base + 64u * i, ctrl.random_burst());
    ctrl.drain();
    b.h.run(300);

    b.apb().wr(PK_REG_CTRL, PK_CTRL_TRAIN_START);
    const Request* r = wait_rise(b, kTypeRetrain, b.now() - 4, 5000);
    if (!b.h.check(r != nullptr, "%s: no retrain request in round %d", test, round)) break;
    bool first_is_read = round != 1;
    ctrl.config().refresh = false;
    if (first_is_read) ctrl.read(base);
    else ctrl.write(base + 64u * 40u, ctrl.random_burst());

    // Latencies follow the retrain as it commits
    uint32_t latency = b.apb().rd(PK_REG_LATENCY);
    while (!r->done() && b.now() - r->rise < 400000) {
      uint32_t now = b.apb().rd(PK_REG_LATENCY);
      if (now != latency && !r->done()) {
        latency = now;
        ctrl.set_latency(static_cast<int>(PK_LATENCY_WRLAT(now)), static_cast<int>(PK_LATENCY_RDLAT(now)));
      }
    }
    if (!b.h.check(r->done() && r->granted(), "%s: retrain of round %d not granted and finished",
                   test, round)) {
      break;
    }
    b.h.run(24);
    ctrl.config().refresh = true;

    // Slice refresh during the retrain and the hand-back
    int64_t last_slice = -1, worst = 0, previous = -1;
    for (int64_t ref : b.watch.slice_refs) {
      if (ref < r->grant || ref > r->fall + timing.dfi_to_dram()) continue;
      if (previous >= 0) worst = std::max(worst, ref - previous);
      previous   = ref;
      last_slice = ref;
    }
    int64_t reach = r->fall + timing.dfi_to_dram();  // first command on the DRAM port
    b.h.note("%s: tREFI %d, retrain %lld to %lld, last slice REF at %lld, first command at %lld "
             "reaches the DRAM at %lld, %lld clocks after that REF (tRFC %d), REF interval up to "
             "%lld",
             test, timing.trefi, static_cast<long long>(r->grant), static_cast<long long>(r->fall),
             static_cast<long long>(last_slice), static_cast<long long>(r->first_cmd),
             static_cast<long long>(reach), static_cast<long long>(reach - last_slice), timing.trfc,
             static_cast<long long>(worst));
    b.h.check(last_slice >= 0, "%s: no slice REF in a retrain of %lld clocks", test,
              static_cast<long long>(r->fall - r->grant));
    b.h.check(worst <= timing.trefi, "%s: slice REF interval %lld above tREFI %d", test,
              static_cast<long long>(worst), timing.trefi);
    b.h.check(reach - last_slice >= timing.trfc,
              "%s: request fell %lld clocks after the slice REF reached the DRAM, tRFC %d", test,
              static_cast<long long>(r->fall - last_slice), timing.trfc);
    b.h.check(r->first_cmd == r->fall, "%s: queued %s issued at %lld, request fell at %lld", test,
              first_is_read ? "RD" : "WR", static_cast<long long>(r->first_cmd),
              static_cast<long long>(r->fall));
    b.h.read_latency();

    // Data written before the retrain reads back
    uint64_t checked = ctrl.reads_checked();
    for (uint32_t i = 0; i < 32; ++i) ctrl.read(base + 64u * i);
    ctrl.drain();
    b.h.check(ctrl.reads_checked() - checked >= 32, "%s: %llu of 32 reads after the retrain checked",
              test, static_cast<unsigned long long>(ctrl.reads_checked() - checked));
  }
  ctrl.config().traffic = false;
  ctrl.drain();
  report_traffic(b, test);
  b.h.finish();
  return b.h.errors();
}

// ============================================================================
// retrain_drain
// ============================================================================
// The controller issues a WR in the clock before it grants the retrain, so
// the write burst and its CRC word are still in flight when the engines
// start. Retrains start at the offset step and at the write-phase step.
int test_retrain_drain(const TestArgs& args) {
  const char* test = "retrain_drain";
  Bench       b(args);
  bring_up(b);
  set_monitor(b, 10, 8, 0xFFFF);
  Controller& ctrl         = b.ctrl();
  ctrl.config().traffic    = true;
  ctrl.config().read_share = 0.5;
  b.h.run(500);
  const uint32_t cfg  = b.apb().rd(PK_REG_TRAIN_CFG);
  const int      lane = static_cast<int>(args.seed % kDqLanes);

  for (int restart : {2, 7}) {
    b.apb().wr(PK_REG_TRAIN_CFG, (cfg & ~(0xFu << PK_TRAIN_RESTART_LSB)) |
                                     (static_cast<uint32_t>(restart) << PK_TRAIN_RESTART_LSB));
    ctrl.config().grant = Grant::AfterWrite;
    int64_t crossing    = cross_alarm(b, {lane}, test);
    if (crossing < 0 || measure_retrain(b, crossing, test, "crossing") < 0) break;
    const Request* r = b.watch.last(kTypeRetrain);
    b.h.run_until([&] { return r->granted(); }, 200);
    ctrl.config().grant = Grant::Prompt;
    if (!b.h.check(r->granted() && r->last_op == kOpWr && r->last_cmd == r->grant - 1,
                   "%s: no WR in the clock before the grant (last command %d at %lld, grant %lld)",
                   test, r->last_op, static_cast<long long>(r->last_cmd),
                   static_cast<long long>(r->grant))) {
      break;
    }
    const SliceTiming& t     = b.h.timing();
    int64_t            dram  = r->last_cmd + t.dfi_to_dram();
    int64_t            crc   = 0;
    for (int edc = kDqLanes; edc < kRxLanes; ++edc) {
      int64_t ui = 40 * (dram + t.wl + t.wcrcl) + 39;
      crc = std::max(crc, b.h.channel().rx_sample_of(edc, ui, b.h.codes().rx_pi[edc]) / 40);
    }
    int64_t burst_end = dram + t.wl;
    int64_t grant     = r->grant;
    finish_retrain(b, test);

    int64_t first_edc = -1, first_tx = -1, first_any = -1;
    for (const auto& change : b.watch.changes) {
      if (change.clock <= grant) continue;
      if (first_any < 0) first_any = change.clock;
      if (first_edc < 0 && (change.rx & kEdcMask)) first_edc = change.clock;
      if (first_tx < 0 && change.tx) first_tx = change.clock;
      if (first_edc >= 0 && first_tx >= 0) break;
    }
    b.h.note("%s: restart step %d, WR at %lld, grant %lld, write burst done %lld, CRC word sampled "
             "by %lld; first probe %lld, first EDC probe %lld, first TX probe %lld",
             test, restart, static_cast<long long>(r->last_cmd), static_cast<long long>(grant),
             static_cast<long long>(burst_end), static_cast<long long>(crc),
             static_cast<long long>(first_any), static_cast<long long>(first_edc),
             static_cast<long long>(first_tx));
    b.h.check(first_edc < 0 || first_edc > crc,
              "%s: EDC lanes probed at %lld, before the CRC word of the WR was sampled (%lld)", test,
              static_cast<long long>(first_edc), static_cast<long long>(crc));
    b.h.check(first_tx < 0 || first_tx > burst_end,
              "%s: TX lanes probed at %lld, before the WR burst left the pins (%lld)", test,
              static_cast<long long>(first_tx), static_cast<long long>(burst_end));
    b.h.check(first_any >= 0, "%s: retrain from step %d changed no AFE code", test, restart);
    check_exact(b, test);
    check_windows(b, test);
  }
  ctrl.config().traffic = false;
  ctrl.drain();
  report_traffic(b, test);
  b.h.finish();
  return b.h.errors();
}

// ============================================================================
// Tracking through refresh gaps
// ============================================================================
struct LatencySet {
  int cmd_delay;
  int rl;
  int wl;
  int settle;
};

struct GapRun {
  int     gaps         = 0;
  int     probed       = 0;
  int     first_at_end = 0;
  int     held         = 0;          // gaps that ended inside an update window
  int64_t least_slack  = INT64_MAX;  // rule 3 margin left by the last change
};

// Tracker on, refresh every 400 clocks, traffic at 70%. With `at_end` the
// controller's first command after each gap is a RD or WR at exactly tRFC.
// The tracker sizes its probes from the trained eye edges, which a restore
// does not load, so these runs start with a full training.
GapRun track_gaps(Bench& b, const LatencySet& set, int gaps, bool at_end, const char* test) {
  SliceTiming& t = b.h.timing();
  t.cmd_delay    = set.cmd_delay;
  t.rl           = set.rl;
  t.wl           = set.wl;
  t.settle       = set.settle;
  t.trefi        = 400;
  b.h.reset();
  b.h.program_timing();
  b.apb().wr(PK_REG_IRQ_ENABLE, kIrqAll);
  if (!b.h.train(test, kTrainWatchdog, kTrainClocks)) return GapRun();
  b.h.check(b.apb().rd(PK_REG_TRACK) & 1u, "%s: TRACK.ENABLE clear", test);
  b.watch.settle_rd   = SettleStats();
  b.watch.settle_rdtr = SettleStats();
  b.watch.settle_wr   = SettleStats();

  Controller& ctrl      = b.ctrl();
  start_traffic(b);
  const uint32_t kOld   = 0x300000u;
  if (at_end) {
    for (uint32_t i = 0; i < 16; ++i) ctrl.write(kOld + 64u * i, ctrl.random_burst());
    ctrl.drain();
  }
  b.watch.record_commands = at_end;
  b.watch.dfi_commands.clear();
  size_t  first_ref  = b.watch.ctrl_refs.size();
  size_t  first_rdtr = b.watch.rdtr.size();
  int64_t start      = b.now();
  int     queued     = 0;
  size_t  seen       = first_ref;
  while (b.watch.ctrl_refs.size() < first_ref + static_cast<size_t>(gaps) + 1) {
    if (at_end && b.watch.ctrl_refs.size() > seen) {
      int64_t ref = b.watch.ctrl_refs.back();
      seen        = b.watch.ctrl_refs.size();
      b.h.run_until([&] { return b.now() >= ref + t.trfc - 1; }, static_cast<uint64_t>(t.trfc));
      if (queued++ % 2 == 0) ctrl.read(kOld + 64u * static_cast<uint32_t>(queued % 16));
      else ctrl.write(0x310000u + 64u * static_cast<uint32_t>(queued), ctrl.random_burst());
    }
    b.h.tick();
    if (b.now() - start > 4000LL * gaps) break;
  }
  ctrl.drain();

  // Each gap: probes, the last change against rule 3, the first command
  GapRun  run;
  int     margin = std::max(3, set.settle + 2 - set.cmd_delay - std::min(set.rl, set.wl));
  for (size_t i = first_ref; i + 1 < b.watch.ctrl_refs.size(); ++i) {
    int64_t ref = b.watch.ctrl_refs[i], end = ref + t.trfc;
    ++run.gaps;
    int64_t last = -1;
    for (const auto& change : b.watch.changes) {
      if (change.clock <= ref || change.clock > end + 16) continue;
      bool swap = false;
      for (const auto& r : b.watch.requests) {
        if (r.granted() && change.clock >= r.grant && change.clock <= r.fall + 2) swap = true;
      }
      if (!swap) last = change.clock;
    }
    if (last >= 0) {
      ++run.probed;
      int64_t slack = end + 2 - margin - last;
      run.least_slack = std::min(run.least_slack, slack);
      b.h.check(slack >= 0,
                "%s: gap of the REF at %lld: AFE change at %lld, decided with %lld gap clocks "
                "left, rule 3 margin %d",
                test, static_cast<long long>(ref), static_cast<long long>(last),
                static_cast<long long>(end - (last - 2)), margin);
    }
    // A window granted at the gap end holds the controller back
    bool held = false;
    for (const auto& r : b.watch.requests) {
      if (r.rise <= end && (!r.done() || r.fall + b.watch.ack_latency >= end)) held = true;
    }
    if (at_end && held) ++run.held;
    if (at_end && !held &&
        std::binary_search(b.watch.dfi_commands.begin(), b.watch.dfi_commands.end(), end)) {
      ++run.first_at_end;
    }
  }
  b.h.note("%s: CMD_DELAY %d RL %d WL %d SETTLE %d: %d gaps, %d probed, %zu RDTR, least rule 3 "
           "slack %lld (margin %d), settle margin RDTR %lld RD %lld WR %lld, %d gaps with a "
           "command at tRFC, %d ended in a window",
           test, set.cmd_delay, set.rl, set.wl, set.settle, run.gaps, run.probed,
           b.watch.rdtr.size() - first_rdtr, static_cast<long long>(run.least_slack), margin,
           static_cast<long long>(b.watch.settle_rdtr.least),
           static_cast<long long>(b.watch.settle_rd.least),
           static_cast<long long>(b.watch.settle_wr.least), run.first_at_end, run.held);
  b.h.check(run.probed >= run.gaps / 2 && b.watch.rdtr.size() > first_rdtr,
            "%s: tracker probed %d of %d gaps", test, run.probed, run.gaps);
  b.h.check(b.watch.settle_rdtr.bursts == 0 || b.watch.settle_rdtr.least >= set.settle,
            "%s: RDTR sampled %lld clocks after an AFE change, SETTLE %d", test,
            static_cast<long long>(b.watch.settle_rdtr.least), set.settle);
  if (at_end) {
    b.h.check(run.first_at_end == run.gaps - run.held && run.first_at_end >= run.gaps / 2,
              "%s: command at tRFC after %d of %d gaps, %d held by a window", test,
              run.first_at_end, run.gaps, run.held);
  }
  uint32_t proto = b.apb().rd(PK_REG_PROTO);
  b.h.check(proto == 0, "%s: PROTO 0x%x with a controller that keeps the rules", test, proto);
  b.watch.record_commands = false;
  ctrl.config().traffic   = false;
  return run;
}

// One bench a latency set, each trained from reset
int run_gap_sets(const TestArgs& args, const std::vector<LatencySet>& sets, bool at_end,
                 const char* test) {
  int errors = 0;
  for (size_t i = 0; i < sets.size(); ++i) {
    TestArgs run = args;
    run.seed     = args.seed * 16 + i;
    Bench b(run);
    track_gaps(b, sets[i], 30, at_end, test);
    b.h.check(b.watch.delayed_checks > 5000, "%s: %llu commands checked in the delay", test,
              static_cast<unsigned long long>(b.watch.delayed_checks));
    report_traffic(b, test);
    b.h.finish();
    errors += b.h.errors();
  }
  return errors;
}

// C8: commands wait longest in the command delay at CMD_DELAY 8
int test_probe_in_delay(const TestArgs& args) {
  return run_gap_sets(args, {{8, 8, 2, 4}, {8, 16, 1, 4}, {7, 4, 2, 6}}, false, "probe_in_delay");
}

// C10: the controller's first command after every gap at exactly tRFC
int test_gap_last_restore(const TestArgs& args) {
  return run_gap_sets(args, {{4, 16, 2, 4}, {1, 8, 5, 8}, {4, 4, 2, 8}}, true, "gap_last_restore");
}

// C11: settle margin of every tracker RDTR
int test_probe_then_rdtr(const TestArgs& args) {
  return run_gap_sets(args, {{4, 8, 2, 4}, {1, 4, 5, 8}, {2, 12, 4, 12}}, false, "probe_then_rdtr");
}

// ============================================================================
// update_deadline
// ============================================================================
// Two controllers that break the bus rules inside a granted tracking window:
// one keeps issuing reads until the deadline, the other also drops its
// acknowledge before the swap. Neither window swaps, and the retry, granted by
// a controller that keeps the rules, swaps the pending shadow in.
int test_update_deadline(const TestArgs& args) {
  const char* test = "update_deadline";
  Bench       b(args);
  bring_up(b);
  const int kTimeout = 256, kAck = 4, kBackoff = 300, kBurstReads = 120;
  set_phyupd_time(b, kBackoff, 16);
  Controller& ctrl = b.ctrl();
  start_traffic(b);
  const uint32_t kOld = 0x100000u;
  for (uint32_t i = 0; i < 16; ++i) ctrl.write(kOld + 64u * i, ctrl.random_burst());
  ctrl.drain();
  b.h.run(200);
  const int trfc = b.h.timing().trfc, trefi = b.h.timing().trefi;

  // Acknowledge low after the grant while the request is still high
  int64_t ack_low = -1;
  b.h.add_monitor([&] {
    const Request* r = b.watch.requests.empty() ? nullptr : &b.watch.requests.back();
    if (ack_low < 0 && r && r->granted() && !r->done() && b.h.phyupd_req() &&
        !b.h.dut().dfi_phyupd_ack) {
      ack_low = static_cast<int64_t>(b.h.now());
    }
  });

  struct Round {
    int         deadline;
    int         pulse;
    const char* what;
  };
  const Round rounds[] = {{64, 0, "lanes busy to the default deadline"},
                          {20, 0, "lanes busy to a deadline of 20"},
                          {64, 10, "acknowledge dropped before the swap"}};
  std::array<LaneRestore, kRxLanes> live = b.h.restored(), previous = b.h.restored();
  int                               number = 0;
  for (const Round& round : rounds) {
    set_phyupd(b, kTimeout, round.deadline, kAck);

    // Away from refresh, so that no REF falls in the window
    b.h.run_until(
        [&] {
          int64_t since = b.watch.ctrl_refs.empty() ? 0 : b.now() - b.watch.ctrl_refs.back();
          return since > trfc + 20 && since < trefi - 400 && !b.h.phyupd_req();
        },
        static_cast<uint64_t>(2 * trefi));
    std::array<LaneRestore, kRxLanes> shadow = live;
    AfeCodes                          before = b.h.codes(), expect = b.h.codes();
    std::vector<int>                  lanes;
    for (int n = 0; n < 2; ++n) {
      int lane = static_cast<int>((args.seed + 7 * n + 5 * number) % kRxLanes);
      lanes.push_back(lane);
      shadow[lane] = open_setting(b, lane, 8, 4);
      write_shadow(b, lane, shadow[lane]);
      apply_codes(expect, lane, shadow[lane]);
    }
    b.apb().wr(PK_REG_PROTO, 0xFFFFFFFFu);
    clear_irq(b);

    // Reads queued at the rise run through the grant, one a clock, so a lane
    // is busy in every clock after it
    ctrl.config().grant       = Grant::Late;
    ctrl.config().grant_delay = 2;
    ctrl.config().ignore_ack  = true;
    ctrl.config().ack_pulse   = round.pulse;
    b.watch.on_rise           = [&](const Request&) {
      for (int i = 0; i < kBurstReads; ++i) ctrl.read(kOld + 64u * static_cast<uint32_t>(i % 16));
    };
    ack_low      = -1;
    size_t index = b.watch.requests.size();
    b.apb().wr(PK_REG_CTRL, PK_CTRL_UPDATE_REQ);
    bool ended = b.h.run_until(
        [&] { return b.watch.requests.size() > index && b.watch.requests[index].done(); }, 2000);
    b.watch.on_rise          = nullptr;
    ctrl.config().ignore_ack = false;
    ctrl.config().ack_pulse  = 0;
    ctrl.config().grant      = Grant::Prompt;
    if (!b.h.check(ended, "%s: %s: no window requested and ended", test, round.what)) break;

    const Request& r = b.watch.requests[index];
    int64_t        end = round.pulse > 0 ? ack_low : r.grant + round.deadline;
    b.h.note("%s: %s: request %lld, grant %lld, acknowledge low %lld, request fell %lld", test,
             round.what, static_cast<long long>(r.rise), static_cast<long long>(r.grant),
             static_cast<long long>(ack_low), static_cast<long long>(r.fall));
    b.h.check(r.type == kTypeTrack && r.granted(), "%s: %s: request type %d granted %d", test,
              round.what, r.type, r.granted());
    if (round.pulse > 0) {
      b.h.check(ack_low == r.grant + round.pulse,
                "%s: %s: acknowledge low at %lld, expected %lld", test, round.what,
                static_cast<long long>(ack_low), static_cast<long long>(r.grant + round.pulse));
    }
    b.h.check(r.fall == end + 1, "%s: %s: request fell at %lld, expected %lld, the clock after the "
              "window ended", test, round.what, static_cast<long long>(r.fall),
              static_cast<long long>(end + 1));
    b.h.run(kAck + 4);
    b.h.check(b.h.codes() == before, "%s: %s: AFE codes changed by a window without a swap", test,
              round.what);
    uint32_t changed = b.watch.rx_changed(r.rise - 1, b.now());
    b.h.check(changed == 0, "%s: %s: RX codes of lanes 0x%05x changed in the window", test,
              round.what, changed);
    uint32_t irq   = irq_status(b);
    uint32_t proto = b.apb().rd(PK_REG_PROTO);
    b.h.check(irq & PK_IRQ_UPD_DEADLINE, "%s: %s: IRQ_STATUS 0x%03x without UPD_DEADLINE", test,
              round.what, irq);
    b.h.check((proto & PK_PROTO_CMD_OWNED) && (irq & PK_IRQ_PROTO),
              "%s: %s: PROTO 0x%x, IRQ_STATUS 0x%03x, expected bit 0 and the PROTO interrupt for "
              "commands in the window",
              test, round.what, proto, irq);
    for (int lane : lanes) check_lane_regs(b, lane, live[lane], &shadow[lane], &previous[lane], test);

    // Retry after the quiet interval and BACKOFF, granted and swapped
    b.h.expect_swap(expect);
    bool retried = b.h.run_until(
        [&] { return b.watch.requests.size() > index + 1 && b.watch.requests[index + 1].done(); },
        static_cast<uint64_t>(kAck + kBackoff + 600));
    if (!b.h.check(retried, "%s: %s: no retry after the window", test, round.what)) break;
    const Request& retry = b.watch.requests[index + 1];
    int64_t        gap   = retry.rise - r.fall;
    b.h.note("%s: %s: retry %lld clocks after the fall, granted %lld, fell %lld", test, round.what,
             static_cast<long long>(gap), static_cast<long long>(retry.grant),
             static_cast<long long>(retry.fall));
    b.h.check(gap >= kAck + kBackoff - 1 && gap <= kAck + kBackoff + 2,
              "%s: %s: retry %lld clocks after the fall, ACK_LATENCY + BACKOFF = %d", test,
              round.what, static_cast<long long>(gap), kAck + kBackoff);
    b.h.check(retry.type == kTypeTrack && retry.granted(), "%s: %s: retry type %d granted %d", test,
              round.what, retry.type, retry.granted());
    b.h.check(b.h.codes() == expect, "%s: %s: overrides not swapped in by the retry", test,
              round.what);
    for (int lane : lanes) check_lane_regs(b, lane, shadow[lane], &shadow[lane], &live[lane], test);
    previous = live;
    live     = shadow;
    ++number;
  }
  check_no_verify_hold(b, static_cast<int>(args.seed % kRxLanes), 16, test);
  b.h.run(3000);
  ctrl.config().traffic = false;
  ctrl.drain();
  return close_update(b, test, 1000);
}

// ============================================================================
// update_refresh
// ============================================================================
// A tracking request meeting a controller REF: the request high before the
// REF and granted inside its gap, the request asked for inside the gap, and a
// grant that arrives with the REF, which breaks the bus rules.
int test_update_refresh(const TestArgs& args) {
  const char* test = "update_refresh";
  Bench       b(args);
  bring_up(b);
  const int kTimeout = 2000, kAck = 4;
  set_phyupd(b, kTimeout, 64, kAck);
  set_phyupd_time(b, 300, 16);
  Controller&        ctrl = b.ctrl();
  const SliceTiming& t    = b.h.timing();
  const int          hold = std::max(2, t.settle + 1 - t.cmd_delay - std::min(t.rl, t.wl));
  start_traffic(b);
  b.h.run(300);

  std::array<LaneRestore, kRxLanes> live = b.h.restored();
  auto override_lanes = [&](int round, AfeCodes& expect) {
    expect = b.h.codes();
    for (int n = 0; n < 2; ++n) {
      int         lane = static_cast<int>((args.seed + 3 * n + 5 * round) % kRxLanes);
      LaneRestore s    = open_setting(b, lane, 8, 4);
      write_shadow(b, lane, s);
      apply_codes(expect, lane, s);
      live[lane] = s;
    }
    b.h.expect_swap(expect);
  };
  // The controller's next REF is due in `lead` clocks
  auto before_ref = [&](int lead) {
    b.h.run_until(
        [&] {
          int64_t last = b.watch.ctrl_refs.empty() ? -1 : b.watch.ctrl_refs.back();
          return last >= 0 && last + t.trefi - b.now() == lead;
        },
        static_cast<uint64_t>(2 * t.trefi));
  };
  auto swap_clock = [&](const Request& r) {
    for (const auto& change : b.watch.changes) {
      if (change.clock > r.rise && change.clock <= r.fall + 2) return change.clock;
    }
    return int64_t(-1);
  };
  b.apb().wr(PK_REG_PROTO, 0xFFFFFFFFu);
  clear_irq(b);

  // Request first, REF with the acknowledge low, grant 20 clocks into the gap
  {
    const char* what = "request before the REF";
    AfeCodes    expect;
    ctrl.config().grant = Grant::Deny;
    before_ref(60);
    size_t index = b.watch.requests.size();
    size_t refs  = b.watch.ctrl_refs.size();
    override_lanes(0, expect);
    b.apb().wr(PK_REG_CTRL, PK_CTRL_UPDATE_REQ);
    b.h.run_until([&] { return b.watch.ctrl_refs.size() > refs; }, 200);
    int64_t ref = b.watch.ctrl_refs.size() > refs ? b.watch.ctrl_refs[refs] : -1;
    b.h.run_until([&] { return ref >= 0 && b.now() >= ref + 20; }, 200);
    ctrl.config().grant = Grant::Prompt;
    bool ended = b.h.run_until(
        [&] { return b.watch.requests.size() > index && b.watch.requests[index].done(); }, 400);
    if (b.h.check(ended && ref >= 0, "%s: %s: no REF or no window", test, what)) {
      const Request& r    = b.watch.requests[index];
      int64_t        swap = swap_clock(r);
      b.h.note("%s: %s: request %lld, REF %lld, grant %lld, AFE change %lld, fall %lld", test,
               what, static_cast<long long>(r.rise), static_cast<long long>(ref),
               static_cast<long long>(r.grant), static_cast<long long>(swap),
               static_cast<long long>(r.fall));
      b.h.check(r.rise < ref && r.granted() && r.grant > ref && r.grant < ref + t.trfc,
                "%s: %s: request not high across the REF and granted in its gap", test, what);
      b.h.check(swap > ref && swap < ref + t.trfc && r.fall == swap + hold - 1,
                "%s: %s: AFE change at %lld, request fell at %lld, expected a swap inside the gap "
                "and the fall H = %d clocks after the swap decision",
                test, what, static_cast<long long>(swap), static_cast<long long>(r.fall), hold);
      b.h.check(b.h.codes() == expect, "%s: %s: overrides not swapped in", test, what);
      for (const auto& change : b.watch.changes) {
        if (change.clock <= ref || change.clock > ref + t.trfc || change.clock == swap) continue;
        b.h.fail("%s: %s: AFE change at %lld in the gap besides the swap (rx 0x%05x, tx 0x%04x)",
                 test, what, static_cast<long long>(change.clock), change.rx, change.tx);
      }
    }
    wait_gap_end(b, b.now(), static_cast<uint64_t>(2 * t.trefi));
  }

  // REF first, the request asked for 20 clocks into the gap
  {
    const char* what = "request asked for inside the gap";
    AfeCodes    expect;
    ctrl.config().grant = Grant::Prompt;
    before_ref(1);
    size_t refs = b.watch.ctrl_refs.size();
    b.h.run_until([&] { return b.watch.ctrl_refs.size() > refs; }, 20);
    int64_t ref = b.watch.ctrl_refs.size() > refs ? b.watch.ctrl_refs[refs] : -1;
    b.h.run_until([&] { return ref >= 0 && b.now() >= ref + 20; }, 200);
    size_t index = b.watch.requests.size();
    override_lanes(1, expect);
    b.apb().wr(PK_REG_CTRL, PK_CTRL_UPDATE_REQ);
    bool ended = b.h.run_until(
        [&] { return b.watch.requests.size() > index && b.watch.requests[index].done(); },
        static_cast<uint64_t>(t.trfc + 400));
    if (b.h.check(ended && ref >= 0, "%s: %s: no REF or no window", test, what)) {
      const Request& r = b.watch.requests[index];
      b.h.note("%s: %s: REF %lld, request %lld (%lld clocks after the REF), fall %lld", test, what,
               static_cast<long long>(ref), static_cast<long long>(r.rise),
               static_cast<long long>(r.rise - ref), static_cast<long long>(r.fall));
      b.h.check(r.rise >= ref + t.trfc + 2, "%s: %s: request rose %lld clocks after the REF, "
                "before tRFC %d + 2", test, what, static_cast<long long>(r.rise - ref), t.trfc);
      b.h.check(r.granted() && b.h.codes() == expect, "%s: %s: overrides not swapped in", test,
                what);
    }
    wait_gap_end(b, b.now(), static_cast<uint64_t>(2 * t.trefi));
  }

  // UPDATE_REQ written from 6 clocks before to 6 clocks after a REF. A request
  // may rise up to 2 clocks after the REF, and any later one waits for the end
  // of the gap.
  {
    const char* what = "request rising next to the REF";
    int         near = 0, after = 0;
    for (int offset = -6; offset <= 6; ++offset) {
      AfeCodes expect;
      ctrl.config().grant = Grant::Deny;
      override_lanes(10 + offset, expect);
      before_ref(offset < 0 ? -offset : 1);
      size_t refs = b.watch.ctrl_refs.size();
      if (offset >= 0) {
        b.h.run_until([&] { return b.watch.ctrl_refs.size() > refs; }, 20);
        int64_t ref = b.watch.ctrl_refs.size() > refs ? b.watch.ctrl_refs[refs] : -1;
        b.h.run_until([&] { return ref >= 0 && b.now() >= ref + offset; }, 20);
      }
      size_t index = b.watch.requests.size();
      b.apb().wr(PK_REG_CTRL, PK_CTRL_UPDATE_REQ);
      b.h.run_until([&] { return b.watch.ctrl_refs.size() > refs; }, 20);
      int64_t ref = b.watch.ctrl_refs.size() > refs ? b.watch.ctrl_refs[refs] : -1;
      b.h.run_until([&] { return ref >= 0 && b.now() >= ref + 20; }, 200);
      ctrl.config().grant = Grant::Prompt;
      bool ended = b.h.run_until(
          [&] { return b.watch.requests.size() > index && b.watch.requests[index].done(); },
          static_cast<uint64_t>(t.trfc + 400));
      if (!b.h.check(ended && ref >= 0, "%s: %s: offset %d, no REF or no window", test, what,
                     offset)) {
        break;
      }
      const Request& r    = b.watch.requests[index];
      int64_t        rise = r.rise - ref;
      int64_t        swap = swap_clock(r);
      b.h.note("%s: %s: UPDATE_REQ at REF %+d, request at REF %+lld, grant %+lld, swap %+lld", test,
               what, offset, static_cast<long long>(rise), static_cast<long long>(r.grant - ref),
               static_cast<long long>(swap - ref));
      b.h.check(rise <= 2 || rise >= t.trfc + 2,
                "%s: %s: request rose %lld clocks after the REF, between 3 and tRFC %d + 1", test,
                what, static_cast<long long>(rise), t.trfc);
      if (rise >= 0 && rise <= 2) {
        ++near;
        b.h.check(r.granted() && r.grant >= ref + 20 && swap > r.grant && swap < ref + t.trfc,
                  "%s: %s: request of REF %+lld not kept high and swapped inside the gap", test,
                  what, static_cast<long long>(rise));
      }
      after += rise >= t.trfc + 2 ? 1 : 0;
      b.h.check(r.granted() && b.h.codes() == expect, "%s: %s: offset %d, overrides not swapped in",
                test, what, offset);
      wait_gap_end(b, b.now(), static_cast<uint64_t>(2 * t.trefi));
    }
    b.h.note("%s: %s: %d requests rose 0 to 2 clocks after the REF, %d after its gap", test, what,
             near, after);
    b.h.check(near > 0 && after > 0, "%s: %s: the offsets did not reach both sides of clock REF "
              "+ 2 (%d and %d)", test, what, near, after);
  }
  uint32_t proto = b.apb().rd(PK_REG_PROTO);
  b.h.check(proto == 0, "%s: PROTO 0x%x with the bus rules kept", test, proto);

  // The acknowledge arrives in the clock of the REF
  {
    const char* what = "acknowledge in the clock of the REF";
    AfeCodes    expect;
    ctrl.config().grant = Grant::Deny;
    before_ref(60);
    size_t index = b.watch.requests.size();
    size_t refs  = b.watch.ctrl_refs.size();
    size_t dram  = b.h.dram().refresh_clocks().size();
    override_lanes(2, expect);
    b.apb().wr(PK_REG_CTRL, PK_CTRL_UPDATE_REQ);
    b.h.run_until([&] { return b.watch.requests.size() > index; }, 60);
    ctrl.config().grant = Grant::WithRefresh;
    bool ended = b.h.run_until(
        [&] { return b.watch.requests.size() > index && b.watch.requests[index].done(); }, 400);
    ctrl.config().grant = Grant::Prompt;
    b.h.run(t.dfi_to_dram() + 4);
    if (b.h.check(ended && b.watch.ctrl_refs.size() > refs, "%s: %s: no REF or no window", test,
                  what)) {
      const Request& r    = b.watch.requests[index];
      int64_t        ref  = b.watch.ctrl_refs.back();
      int64_t        swap = swap_clock(r);
      for (size_t i = refs; i < b.watch.ctrl_refs.size(); ++i) {
        if (b.watch.ctrl_refs[i] == r.grant) ref = r.grant;
      }
      b.h.note("%s: %s: request %lld, REF and grant %lld/%lld, AFE change %lld, fall %lld", test,
               what, static_cast<long long>(r.rise), static_cast<long long>(ref),
               static_cast<long long>(r.grant), static_cast<long long>(swap),
               static_cast<long long>(r.fall));
      b.h.check(r.granted() && r.grant == ref, "%s: %s: grant at %lld, REF at %lld", test, what,
                static_cast<long long>(r.grant), static_cast<long long>(ref));
      b.h.check(swap > r.grant && b.h.codes() == expect, "%s: %s: overrides not swapped in", test,
                what);
      b.h.check(b.h.dram().refresh_clocks().size() > dram, "%s: %s: REF not passed to the DRAM",
                test, what);
      proto = b.apb().rd(PK_REG_PROTO);
      uint32_t irq = irq_status(b);
      b.h.check((proto & PK_PROTO_CMD_OWNED) && (irq & PK_IRQ_PROTO),
                "%s: %s: PROTO 0x%x, IRQ_STATUS 0x%03x, expected bit 0 and its interrupt", test,
                what, proto, irq);
    }
  }
  uint32_t irq = irq_status(b);
  b.h.check(!(irq & (PK_IRQ_UPD_TIMEOUT | PK_IRQ_UPD_DEADLINE | PK_IRQ_ROLLBACK)),
            "%s: IRQ_STATUS 0x%03x", test, irq);
  b.h.run(2 * t.trefi);
  ctrl.config().traffic = false;
  ctrl.drain();
  return close_update(b, test, 1000);
}

// ============================================================================
// update_refresh_verify
// ============================================================================
// Trained, tracker on. A window granted inside a gap makes no probe in that
// gap. A bad override swapped in by a grant that arrives with a REF is not
// verified in that REF's gap, which broke the bus rules, but in the gap of the
// controller's next REF, and is rolled back there.
int test_update_refresh_verify(const TestArgs& args) {
  const char* test = "update_refresh_verify";
  Bench       b(args);
  b.h.reset();
  b.h.program_timing();
  b.apb().wr(PK_REG_IRQ_ENABLE, kIrqAll);
  if (!b.h.train(test, kTrainWatchdog, kTrainClocks)) return b.h.errors();
  set_phyupd(b, 2000, 64, 4);
  set_phyupd_time(b, 300, 16);
  set_monitor(b, 10, 64, 256, false);
  Controller&        ctrl = b.ctrl();
  const SliceTiming& t    = b.h.timing();
  start_traffic(b);
  b.h.run(500);
  auto before_ref = [&](int lead) {
    b.h.run_until(
        [&] {
          int64_t last = b.watch.ctrl_refs.empty() ? -1 : b.watch.ctrl_refs.back();
          return last >= 0 && last + t.trefi - b.now() == lead && !b.h.phyupd_req();
        },
        static_cast<uint64_t>(4 * t.trefi));
  };
  b.apb().wr(PK_REG_PROTO, 0xFFFFFFFFu);
  clear_irq(b);

  // Request high across a REF, granted in its gap: no probe there
  {
    const char* what   = "grant inside the gap";
    const int   lane   = static_cast<int>(args.seed % kRxLanes);
    AfeCodes    expect = b.h.codes();
    ctrl.config().grant = Grant::Deny;
    LaneRestore live    = read_live(b)[lane], s = live;
    for (int step : {3, -3, 2, -2, 1, -1}) {
      s       = live;
      s.upper = live.upper + step;
      s.lower = live.lower - step;
      if (lane_open(b, lane, s)) break;
    }
    b.h.check(lane_open(b, lane, s), "%s: %s: no open setting next to lane %d's live one", test,
              what, lane);
    apply_codes(expect, lane, s);

    // The APB accesses take a few clocks each, so the settings are read first
    before_ref(60);
    size_t refs  = b.watch.ctrl_refs.size();
    size_t index = b.watch.requests.size();
    write_shadow(b, lane, s);
    b.apb().wr(PK_REG_CTRL, PK_CTRL_UPDATE_REQ);
    b.h.run_until([&] { return b.watch.ctrl_refs.size() > refs; }, 200);
    int64_t ref = b.watch.ctrl_refs.size() > refs ? b.watch.ctrl_refs[refs] : -1;
    b.h.run_until([&] { return ref >= 0 && b.now() >= ref + 20; }, 200);
    ctrl.config().grant = Grant::Prompt;
    bool ended = b.h.run_until(
        [&] { return b.watch.requests.size() > index && b.watch.requests.back().done(); }, 400);
    b.h.run_until([&] { return ref >= 0 && b.now() > ref + t.trfc + 4; }, 400);
    if (b.h.check(ended && ref >= 0, "%s: %s: no REF or no window", test, what)) {
      const Request& r = b.watch.requests[index];
      int64_t        swap = -1;
      int            others = 0;
      for (const auto& change : b.watch.changes) {
        if (change.clock <= ref || change.clock > ref + t.trfc) continue;
        if (r.granted() && change.clock > r.grant && change.clock <= r.fall + 2 && swap < 0) {
          swap = change.clock;
        } else {
          ++others;
        }
      }
      size_t rdtr = 0;
      for (int64_t clock : b.watch.rdtr) rdtr += clock > ref && clock <= ref + t.trfc ? 1 : 0;

      // The gap before, with no request high, shows that the tracker probes
      int64_t previous = refs > 0 ? b.watch.ctrl_refs[refs - 1] : -1;
      int     probes   = 0;
      for (const auto& change : b.watch.changes) {
        probes += previous >= 0 && change.clock > previous && change.clock <= previous + t.trfc;
      }
      b.h.check(probes > 0, "%s: %s: no AFE change in the gap of the REF at %lld, which had no "
                "request, so the tracker's probes cannot be told apart", test, what,
                static_cast<long long>(previous));
      b.h.note("%s: %s: request %lld, REF %lld, grant %lld, swap %lld, fall %lld, %d other AFE "
               "changes and %zu RDTR in the gap",
               test, what, static_cast<long long>(r.rise), static_cast<long long>(ref),
               static_cast<long long>(r.grant), static_cast<long long>(swap),
               static_cast<long long>(r.fall), others, rdtr);
      b.h.check(r.rise < ref && r.granted() && r.grant > ref && swap > ref,
                "%s: %s: request not high across the REF and swapped in its gap", test, what);
      b.h.check(others == 0, "%s: %s: %d AFE changes in the gap besides the swap", test, what,
                others);
      b.h.check(lane_codes_equal(b.h.codes(), expect, lane, false),
                "%s: %s: lane %d override not swapped in", test, what, lane);
    }
    wait_gap_end(b, b.now(), static_cast<uint64_t>(2 * t.trefi));
    wait_gap_end(b, b.now(), static_cast<uint64_t>(2 * t.trefi));
  }

  // A bad override swapped in by a grant in the clock of a REF
  {
    const char* what = "grant with the REF";
    const int   lane = static_cast<int>((args.seed + 7) % kDqLanes);
    ctrl.config().traffic = false;
    ctrl.drain();
    ctrl.config().grant = Grant::Deny;
    LaneRestore old     = read_live(b)[lane];
    LaneRestore bad     = old;
    bad.upper           = std::min(127, old.upper + 32);
    b.h.check(!lane_open(b, lane, bad), "%s: lane %d upper %d inside the eye", test, lane,
              bad.upper);
    before_ref(60);
    AfeCodes before = b.h.codes();
    size_t   refs   = b.watch.ctrl_refs.size();
    size_t   index  = b.watch.requests.size();
    write_shadow(b, lane, bad);
    b.apb().wr(PK_REG_CTRL, PK_CTRL_UPDATE_REQ);
    b.h.run_until([&] { return b.watch.requests.size() > index; }, 60);
    ctrl.config().grant = Grant::WithRefresh;
    bool ended = b.h.run_until(
        [&] { return b.watch.requests.size() > index && b.watch.requests.back().done(); }, 400);
    ctrl.config().grant = Grant::Prompt;
    if (!b.h.check(ended && b.watch.ctrl_refs.size() > refs, "%s: %s: no window", test, what)) {
      return b.h.errors();
    }
    const Request& r     = b.watch.requests[index];
    int64_t        first = b.watch.ctrl_refs[refs];
    b.h.check(r.granted() && r.grant == first && b.h.codes().upper[lane] == bad.upper,
              "%s: %s: grant %lld, REF %lld, lane %d upper %d, expected the grant with the REF "
              "and %d swapped in",
              test, what, static_cast<long long>(r.grant), static_cast<long long>(first), lane,
              b.h.codes().upper[lane], bad.upper);

    // Rolled back in the gap of the next REF, not in this one
    size_t  next_index = refs + 1;
    bool    next_gap   = b.h.run_until(
        [&] {
          return b.watch.ctrl_refs.size() > next_index &&
                 b.now() > b.watch.ctrl_refs[next_index] + t.trfc + 16;
        },
        static_cast<uint64_t>(3 * t.trefi));
    int64_t second = next_gap ? b.watch.ctrl_refs[next_index] : -1;
    int64_t back   = -1;
    for (const auto& change : b.watch.changes) {
      if (change.clock > r.fall && ((change.rx >> lane) & 1u)) {
        back = change.clock;
        break;
      }
    }
    b.h.note("%s: %s: REF and grant %lld, swap before %lld, next REF %lld, lane %d changed at %lld",
             test, what, static_cast<long long>(first), static_cast<long long>(r.fall),
             static_cast<long long>(second), lane, static_cast<long long>(back));
    b.h.check(second >= 0 && back > second && back <= second + t.trfc,
              "%s: %s: lane %d rolled back at %lld, expected inside the gap of the REF at %lld and "
              "not in the gap of the REF at %lld",
              test, what, lane, static_cast<long long>(back), static_cast<long long>(second),
              static_cast<long long>(first));
    b.h.check(lane_codes_equal(b.h.codes(), before, lane, false),
              "%s: %s: lane %d AFE codes after the rollback are not the pre-swap codes", test, what,
              lane);
    check_lane_regs(b, lane, old, &old, &old, test);
    for (const auto& other : b.watch.requests) {
      if (other.type != kTypeTrack || other.rise < r.fall || other.rise >= second + t.trfc) continue;
      b.h.fail("%s: %s: tracking request at %lld, before the verifying gap ended at %lld", test,
               what, static_cast<long long>(other.rise), static_cast<long long>(second + t.trfc));
    }
    uint32_t irq   = irq_status(b);
    uint32_t proto = b.apb().rd(PK_REG_PROTO);
    b.h.check(irq & PK_IRQ_ROLLBACK, "%s: %s: no ROLLBACK interrupt (0x%03x)", test, what, irq);
    b.h.check(proto & PK_PROTO_CMD_OWNED, "%s: %s: PROTO 0x%x without bit 0", test, what, proto);
  }
  start_traffic(b);
  b.h.run(4000);
  ctrl.config().traffic = false;
  ctrl.drain();
  return close_update(b, test, 1000);
}

// ============================================================================
// bad_override_alarm
// ============================================================================
// An upper threshold far outside the eye is swapped in by an override, and its
// errors raise a lane alarm. The controller denies the retrain request, and
// the first refresh gap after the swap still verifies it and rolls the lane
// back. The alarm then clears as the errors leave the window. Trained first,
// because the verify is sized from the trained eye edges.
int test_bad_override_alarm(const TestArgs& args) {
  const char* test = "bad_override_alarm";
  Bench       b(args);
  b.h.reset();
  b.h.program_timing();
  b.apb().wr(PK_REG_IRQ_ENABLE, kIrqAll);
  if (!b.h.train(test, kTrainWatchdog, kTrainClocks)) return b.h.errors();
  const int kTimeout = 4000, kBackoff = 1024, kAck = 4, kLog2 = 8;
  set_phyupd(b, kTimeout, 64, kAck);
  set_phyupd_time(b, kBackoff, 16);
  set_monitor(b, kLog2, 8, 0xFFFF);
  Controller& ctrl      = b.ctrl();
  ctrl.config().traffic = true;
  b.h.run(500);
  const int     trfc = b.h.timing().trfc, trefi = b.h.timing().trefi;
  const int     lane   = static_cast<int>(args.seed % kDqLanes);
  const int64_t bucket = int64_t(1) << kLog2;
  const int64_t window = 16 * bucket;

  // Override, away from refresh
  b.h.run_until(
      [&] {
        int64_t since = b.watch.ctrl_refs.empty() ? 0 : b.now() - b.watch.ctrl_refs.back();
        return since > trfc + 40 && since < trefi - 300 && !b.h.phyupd_req();
      },
      static_cast<uint64_t>(4 * trefi));
  LaneRestore old = read_live(b)[lane];
  LaneRestore bad = old;
  bad.upper       = std::min(127, old.upper + 32);
  if (!b.h.check(!lane_open(b, lane, bad), "%s: lane %d upper threshold %d still inside the eye",
                 test, lane, bad.upper)) {
    return b.h.errors();
  }
  clear_irq(b);
  AfeCodes before = b.h.codes(), expect = b.h.codes();
  apply_codes(expect, lane, bad);
  write_shadow(b, lane, bad);
  size_t index = b.watch.requests.size();
  b.apb().wr(PK_REG_CTRL, PK_CTRL_UPDATE_REQ);
  bool swapped = b.h.run_until(
      [&] {
        return b.watch.requests.size() > index && b.watch.requests.back().done() &&
               lane_codes_equal(b.h.codes(), expect, lane, false);
      },
      3000);
  ctrl.config().grant = Grant::Deny;
  if (!b.h.check(swapped, "%s: override of lane %d not swapped in", test, lane)) return b.h.errors();
  int64_t swap = b.now();

  // Alarm and a denied retrain request before the gap
  const Request* retrain = wait_rise(b, kTypeRetrain, swap, 1500);
  if (!b.h.check(retrain != nullptr, "%s: no retrain request after the bad swap", test)) {
    return b.h.errors();
  }
  uint32_t alarms = b.apb().rd(PK_REG_ALARMS);
  b.h.check(alarms & (1u << lane), "%s: ALARMS 0x%05x without lane %d", test, alarms, lane);
  b.h.check(irq_status(b) & PK_IRQ_ALARM, "%s: no ALARM interrupt", test);

  // Rolled back inside the first gap after the swap, with the request high
  wait_gap_end(b, swap, static_cast<uint64_t>(2 * trefi));
  int64_t ref = ref_after(b, swap);
  b.h.run(16);
  int64_t back = -1;
  for (const auto& change : b.watch.changes) {
    if (change.clock > swap && ((change.rx >> lane) & 1u)) {
      back = change.clock;
      break;
    }
  }
  b.h.note("%s: lane %d upper %d swapped in by %lld, retrain request %lld, gap from %lld, lane "
           "changed at %lld",
           test, lane, bad.upper, static_cast<long long>(swap),
           static_cast<long long>(retrain->rise), static_cast<long long>(ref),
           static_cast<long long>(back));
  b.h.check(retrain->rise < ref && !retrain->granted() && (!retrain->done() || retrain->fall > back),
            "%s: retrain request %lld to %lld not pending through the gap of %lld", test,
            static_cast<long long>(retrain->rise), static_cast<long long>(retrain->fall),
            static_cast<long long>(ref));
  b.h.check(ref >= 0 && back > ref && back <= ref + trfc,
            "%s: lane %d not rolled back inside the gap %lld to %lld (first change %lld)", test, lane,
            static_cast<long long>(ref), static_cast<long long>(ref + trfc),
            static_cast<long long>(back));
  b.h.check(lane_codes_equal(b.h.codes(), before, lane, false),
            "%s: lane %d AFE codes after the rollback are not the pre-swap codes", test, lane);
  check_lane_regs(b, lane, old, &old, &old, test);
  uint32_t irq = irq_status(b);
  b.h.check(irq & PK_IRQ_ROLLBACK, "%s: no ROLLBACK interrupt (0x%03x)", test, irq);
  b.h.check(retrain_state(b) == 1, "%s: retrain state %d, requested and not granted is 1", test,
            retrain_state(b));

  // The alarm clears once the errors have left the window
  b.h.run(200);
  uint32_t illegal  = b.apb().lane_rd(lane, PK_LN_ILLEGAL);
  int64_t  clear_at = -1;
  while (b.now() < back + 3 * window) {
    b.h.run(static_cast<uint64_t>(bucket / 2));
    if (!(b.apb().rd(PK_REG_ALARMS) & (1u << lane))) {
      clear_at = b.now();
      break;
    }
  }
  b.h.note("%s: lane %d ILLEGAL %u, alarm clear by %lld, %lld clocks after the rollback (window "
           "%lld)",
           test, lane, illegal, static_cast<long long>(clear_at),
           static_cast<long long>(clear_at - back), static_cast<long long>(window));
  b.h.check(clear_at >= 0 && clear_at - back <= window + 2 * bucket,
            "%s: lane %d alarm not clear within 16 buckets of the rollback", test, lane);
  uint32_t later = b.apb().lane_rd(lane, PK_LN_ILLEGAL);
  b.h.check(later == illegal, "%s: lane %d ILLEGAL rose from %u to %u after the rollback", test,
            lane, illegal, later);
  b.h.check(b.h.codes().upper[lane] == before.upper[lane],
            "%s: lane %d upper threshold %d, the rejected value swapped in again", test, lane,
            b.h.codes().upper[lane]);

  // The retrain is granted at last
  ctrl.config().grant = Grant::Prompt;
  bool granted = b.h.run_until(
      [&] {
        const Request* r = b.watch.last(kTypeRetrain);
        return r && r->granted();
      },
      static_cast<uint64_t>(kTimeout + kBackoff + 400));
  if (b.h.check(granted, "%s: retrain request not raised again and granted", test)) {
    finish_retrain(b, test);
    b.h.check(irq_status(b) & PK_IRQ_TRAIN_DONE, "%s: no TRAIN_DONE after the retrain", test);
  }
  ctrl.config().traffic = false;
  ctrl.drain();
  report_traffic(b, test);
  b.h.finish();
  return b.h.errors();
}

// ============================================================================
// both_eyes_closed
// ============================================================================
// One DQ lane with both eyes closed through training, tracker on. The lane is
// reported dead, keeps its settings, feeds no alarm, and the other lanes carry
// traffic for the full soak. A healthy lane still gets a retrain.
constexpr uint64_t kClosedSoak = 500000;

int test_both_eyes_closed(const TestArgs& args) {
  const char* test = "both_eyes_closed";
  Bench       b(args);
  const int   dead = 1 + static_cast<int>((args.seed * 5) % 14);
  const auto  soak = static_cast<uint64_t>(soak_length(args, kClosedSoak));
  b.h.channel().set_closed(dead, true);
  b.h.reset();
  b.h.program_timing();
  b.apb().wr(PK_REG_IRQ_ENABLE, kIrqAll);
  if (!b.h.train(test, kTrainWatchdog, kTrainClocks)) return b.h.errors();
  b.h.check(b.apb().rd(PK_REG_TRACK) & 1u, "%s: TRACK.ENABLE clear", test);

  // Reported dead at the read gate
  uint32_t dead_mask = b.apb().rd(PK_REG_LANE_DEAD);
  uint32_t pass_mask = b.apb().rd(PK_REG_LANE_PASS);
  uint32_t stat      = b.apb().lane_rd(dead, PK_LN_LANE_STAT);
  uint32_t irq       = irq_status(b);
  b.h.note("%s: lane %d closed, LANE_DEAD 0x%05x, LANE_PASS 0x%05x, LANE_STAT 0x%x (step %u)", test,
           dead, dead_mask, pass_mask, stat, PK_LN_STAT_STEP(stat));
  if (!b.h.check(dead_mask == (1u << dead), "%s: LANE_DEAD 0x%05x, expected 0x%05x", test,
                 dead_mask, 1u << dead)) {
    return b.h.errors();
  }
  b.h.check(pass_mask == (kAllRx & ~(1u << dead)), "%s: LANE_PASS 0x%05x, expected 0x%05x", test,
            pass_mask, kAllRx & ~(1u << dead));
  b.h.check((stat & PK_LN_STAT_DEAD) && !(stat & PK_LN_STAT_PASS) && PK_LN_STAT_STEP(stat) == 3,
            "%s: LANE_STAT 0x%x, expected dead, not passed, failing step 3", test, stat);
  b.h.check(irq & PK_IRQ_DEAD_LANE, "%s: IRQ_STATUS 0x%03x without DEAD_LANE", test, irq);

  // Masked from tracking: the lane's codes never move in the soak
  b.h.set_eye_mask(1u << dead);
  b.inject.ignore_lanes = 1u << dead;
  b.ref.set_dead(1u << dead);
  set_monitor(b, 10, 64, 256);
  clear_irq(b);
  const AfeCodes frozen   = b.h.codes();
  const uint32_t live_rx  = b.apb().lane_rd(dead, PK_LN_LIVE_RX);
  const uint32_t live_tx  = b.apb().lane_rd(dead, PK_LN_LIVE_TX);
  bool           watching = true;
  int64_t        moved    = -1;
  b.h.add_monitor([&] {
    if (!watching || moved >= 0) return;
    const AfeCodes& now = b.h.codes();
    if (!now.rx_equal(frozen, dead) || !now.tx_equal(frozen, dead)) {
      moved = static_cast<int64_t>(b.h.now());
    }
  });

  Controller& ctrl      = b.ctrl();
  ctrl.config().traffic = true;
  int64_t start         = b.now();
  for (uint64_t run = 0; run < soak; run += 10000) {
    b.h.run(10000);
    uint32_t alarms = b.apb().rd(PK_REG_ALARMS);
    b.h.check(alarms == 0, "%s: ALARMS 0x%05x at clock %lld with only the dead lane failing", test,
              alarms, static_cast<long long>(b.now()));
  }
  watching = false;

  uint32_t illegal = b.apb().lane_rd(dead, PK_LN_ILLEGAL);
  uint32_t window  = b.apb().lane_rd(dead, PK_LN_WINDOW) & 0xFFFFu;
  uint32_t slice   = b.apb().rd(PK_REG_SLICE_WINDOW) & 0xFFFFu;
  int      group   = dead / kGroupDq;
  int      probed  = 0;
  for (const auto& change : b.watch.changes) probed += change.clock > start ? 1 : 0;
  uint32_t crc_rd[kGroups] = {b.apb().rd(PK_REG_CRC_RD0), b.apb().rd(PK_REG_CRC_RD1)};
  uint32_t crc_wr[kGroups] = {b.apb().rd(PK_REG_CRC_WR0), b.apb().rd(PK_REG_CRC_WR1)};
  irq                      = irq_status(b);
  b.h.note("%s: %llu clocks of traffic, %llu reads compared on the other lanes, dead lane ILLEGAL "
           "%u, WINDOW %u, SLICE_WINDOW %u, CRC_RD %u/%u, CRC_WR %u/%u, %d tracking requests, %d "
           "clocks with a tracker change on the other lanes",
           test, static_cast<unsigned long long>(soak),
           static_cast<unsigned long long>(b.inject.reads_compared), illegal, window, slice,
           crc_rd[0], crc_rd[1], crc_wr[0], crc_wr[1], b.watch.count(kTypeTrack, start), probed);
  b.h.check(probed > 0, "%s: the tracker changed no AFE code in the soak", test);
  b.h.check(moved < 0, "%s: dead lane %d AFE codes changed at clock %lld", test, dead,
            static_cast<long long>(moved));
  b.h.check(b.apb().lane_rd(dead, PK_LN_LIVE_RX) == live_rx &&
                b.apb().lane_rd(dead, PK_LN_LIVE_TX) == live_tx,
            "%s: dead lane %d live settings changed", test, dead);
  uint32_t flags = b.apb().rd(PK_REG_LANE_CLAMP) | b.apb().rd(PK_REG_LANE_LIMIT);
  b.h.check(!((flags >> dead) & 1u), "%s: dead lane %d has a tracker clamp or limit flag", test,
            dead);
  b.h.check(illegal > 1000 && window >= 64, "%s: dead lane errors not counted (ILLEGAL %u, WINDOW "
            "%u)", test, illegal, window);
  b.h.check(slice == 0, "%s: SLICE_WINDOW %u, expected 0 with only the dead lane failing", test,
            slice);
  b.h.check(crc_rd[group] > 0 && crc_rd[1 - group] == 0 && crc_wr[1 - group] == 0,
            "%s: CRC counters %u/%u read and %u/%u write, expected failures in group %d only", test,
            crc_rd[0], crc_rd[1], crc_wr[0], crc_wr[1], group);
  for (int lane = 0; lane < kRxLanes; ++lane) {
    if (lane == dead) continue;
    uint32_t count = b.apb().lane_rd(lane, PK_LN_ILLEGAL);
    b.h.check(count == 0, "%s: lane %d ILLEGAL %u, expected 0", test, lane, count);
  }
  b.h.check(b.inject.reads_compared > soak / 10, "%s: %llu reads compared, expected more than %llu",
            test, static_cast<unsigned long long>(b.inject.reads_compared),
            static_cast<unsigned long long>(soak / 10));
  b.h.check(!(irq & (PK_IRQ_ALARM | PK_IRQ_ESCALATION)), "%s: IRQ_STATUS 0x%03x", test, irq);
  b.h.check(retrain_state(b) == 0, "%s: retrain state %d", test, retrain_state(b));
  check_no_request(b, kTypeRetrain, start, test, "with only the dead lane failing");

  // A healthy lane of the other byte group
  int     healthy  = dead < kGroupDq ? 12 : 3;
  int64_t crossing = cross_alarm(b, {healthy}, test);
  if (crossing >= 0 && measure_retrain(b, crossing, test, "healthy lane") >= 0) {
    finish_retrain(b, test);
    uint32_t after = b.apb().rd(PK_REG_LANE_DEAD);
    b.h.check(after == (1u << dead), "%s: LANE_DEAD 0x%05x after the retrain", test, after);
  }
  ctrl.config().traffic = false;
  ctrl.drain();
  report_traffic(b, test);
  b.h.finish();
  return b.h.errors();
}

// ============================================================================
// Minimal build
// ============================================================================
// These tests run on the build without the eye scanner and the drift tracker.
// TRACK.ENABLE keeps its reset value, which that build treats as clear.

// AFE changes after a clock, and commands the slice issued on its own
bool quiet_since(Bench& b, int64_t from, const char* test, const char* when) {
  bool quiet = true;
  for (const auto& change : b.watch.changes) {
    if (change.clock <= from) continue;
    b.h.fail("%s: AFE codes changed at %lld %s (rx 0x%05x, tx 0x%04x)", test,
             static_cast<long long>(change.clock), when, change.rx, change.tx);
    quiet = false;
    break;
  }
  for (int64_t clock : b.watch.rdtr) {
    if (clock <= from) continue;
    b.h.fail("%s: RDTR on the DRAM port at %lld %s", test, static_cast<long long>(clock), when);
    quiet = false;
    break;
  }
  return quiet;
}

void check_no_tracker_flags(Bench& b, const char* test) {
  uint32_t clamp = b.apb().rd(PK_REG_LANE_CLAMP), limit = b.apb().rd(PK_REG_LANE_LIMIT);
  b.h.check(clamp == 0 && limit == 0, "%s: LANE_CLAMP 0x%05x, LANE_LIMIT 0x%05x, expected 0", test,
            clamp, limit);
  for (int lane = 0; lane < kRxLanes; ++lane) {
    uint32_t stat = b.apb().lane_rd(lane, PK_LN_LANE_STAT);
    b.h.check(!(stat & (PK_LN_STAT_CLAMP | PK_LN_STAT_LIMIT)),
              "%s: lane %d LANE_STAT 0x%x with a tracker bit", test, lane, stat);
  }
  uint32_t irq = irq_status(b);
  b.h.check(!(irq & (PK_IRQ_CLAMP | PK_IRQ_LIMIT | PK_IRQ_ROLLBACK | PK_IRQ_EYE_DONE)),
            "%s: IRQ_STATUS 0x%03x with a tracker or eye-scan interrupt", test, irq);
}

// Training from reset, every lane within the training target of its centre
int test_train_min(const TestArgs& args) {
  const char* test = "train_min";
  Bench       b(args);
  b.h.reset();
  b.h.program_timing();
  b.apb().wr(PK_REG_IRQ_ENABLE, kIrqAll);
  if (!b.h.train(test, kTrainWatchdog, kTrainClocks)) return b.h.errors();
  uint32_t pass = b.apb().rd(PK_REG_LANE_PASS), dead = b.apb().rd(PK_REG_LANE_DEAD);
  b.h.note("%s: TRAIN_CLOCKS %u, LANE_PASS 0x%05x, LANE_DEAD 0x%05x", test,
           b.apb().rd(PK_REG_TRAIN_CLOCKS), pass, dead);
  b.h.check(pass == kAllRx && dead == 0, "%s: LANE_PASS 0x%05x LANE_DEAD 0x%05x, expected every "
            "lane passed", test, pass, dead);
  b.h.check(irq_status(b) & PK_IRQ_TRAIN_DONE, "%s: no TRAIN_DONE", test);

  const SliceTiming& t     = b.h.timing();
  const int          gate  = b.h.restored_gate();
  std::array<LaneRestore, kRxLanes> live = read_live(b);
  double worst_phase = 0, worst_code = 0;
  for (int lane = 0; lane < kRxLanes; ++lane) {
    Channel& ch    = b.h.channel();
    double   read  = live[lane].read_phase - ch.read_phase_centre(lane, t.rl, gate);
    double   upper = live[lane].upper - ch.upper_centre(lane);
    double   lower = live[lane].lower - ch.lower_centre(lane);
    double   write = lane < kTxLanes ? live[lane].write_phase - ch.write_phase_centre(lane) : 0.0;
    worst_phase    = std::max({worst_phase, std::fabs(read), std::fabs(write)});
    worst_code     = std::max({worst_code, std::fabs(upper), std::fabs(lower)});
    b.h.check(std::fabs(read) <= 2.0 && std::fabs(write) <= 2.0,
              "%s: lane %d read phase %+.1f and write phase %+.1f steps from the centre, at most 2",
              test, lane, read, write);
    b.h.check(std::fabs(upper) <= 2.0 && std::fabs(lower) <= 2.0,
              "%s: lane %d thresholds %+.1f and %+.1f codes from the centre, at most 2", test, lane,
              upper, lower);
  }
  b.h.note("%s: gate %d, largest phase error %.1f steps, largest threshold error %.1f codes", test,
           gate, worst_phase, worst_code);

  int64_t trained = b.now();
  start_traffic(b);
  b.h.run(20000);
  b.ctrl().config().traffic = false;
  b.ctrl().drain();
  b.h.check(b.watch.count(kTypeTrack, trained) == 0, "%s: tracking request after training", test);
  quiet_since(b, trained, test, "after training");
  check_no_tracker_flags(b, test);
  return close_update(b, test, 2000);
}

// Random traffic with refresh: no request, no probe, no AFE change
int test_traffic_min(const TestArgs& args) {
  const char* test = "traffic_min";
  Bench       b(args);
  bring_up(b, true);
  b.h.check(b.apb().rd(PK_REG_TRACK) & 1u, "%s: TRACK.ENABLE not at its reset value 1", test);
  clear_irq(b);
  int64_t from = b.now();
  start_traffic(b);
  b.h.run(50000);
  b.ctrl().config().traffic = false;
  b.ctrl().drain();
  b.h.note("%s: %zu requests, %zu AFE changes, %zu RDTR since the restore", test,
           b.watch.requests.size(), b.watch.changes.size(), b.watch.rdtr.size());
  b.h.check(b.watch.requests.empty(), "%s: %zu PHY-update requests", test, b.watch.requests.size());
  quiet_since(b, from, test, "under traffic");
  check_no_tracker_flags(b, test);
  uint32_t irq = irq_status(b), proto = b.apb().rd(PK_REG_PROTO);
  b.h.check(irq == 0 && proto == 0, "%s: IRQ_STATUS 0x%03x, PROTO 0x%x, expected 0", test, irq,
            proto);
  return close_update(b, test, 10000);
}

// Overrides swapped in by UPDATE_REQ, as update_cost
int test_update_min(const TestArgs& args) { return run_update_cost(args, 8, 100, "update_min"); }

// Registers and requests of the absent units
int test_absent_units_min(const TestArgs& args) {
  const char* test = "absent_units_min";
  Bench       b(args);
  bring_up(b, true);
  Controller& ctrl = b.ctrl();
  Apb&        apb  = b.apb();
  clear_irq(b);
  start_traffic(b);
  const int64_t from  = b.now();
  const int     trefi = b.h.timing().trefi;

  // Eye scanner: configuration kept, start and abort ignored, RAM reads zero
  const uint32_t eye_cfg = (5u << 12) | (1u << 8) | 3u;
  apb.wr(PK_REG_EYE_CFG, eye_cfg);
  uint32_t value = apb.rd(PK_REG_EYE_CFG);
  b.h.check(value == eye_cfg, "%s: EYE_CFG 0x%x, written 0x%x", test, value, eye_cfg);
  apb.wr(PK_REG_CTRL, PK_CTRL_EYE_START);
  for (int n = 0; n < 8; ++n) {
    b.h.run(500);
    uint32_t status = apb.rd(PK_REG_STATUS);
    b.h.check(!(status & PK_STATUS_EYE_BUSY), "%s: STATUS 0x%x with EYE_BUSY", test, status);
  }
  apb.wr(PK_REG_CTRL, PK_CTRL_EYE_ABORT);
  b.h.run(200);
  value = apb.rd(PK_REG_EYE_STATUS);
  b.h.check(value == 0, "%s: EYE_STATUS 0x%x, expected 0", test, value);
  b.h.check(b.watch.count(2) == 0, "%s: eye-scan request raised", test);

  std::vector<uint16_t> words = {PK_EYE_RAM_BASE, PK_EYE_RAM_BASE + 4,
                                 static_cast<uint16_t>(PK_EYE_RAM_BASE + 4 * (PK_EYE_RAM_WORDS - 1))};
  for (int n = 0; n < 8; ++n) {
    words.push_back(static_cast<uint16_t>(PK_EYE_RAM_BASE + 4 * (b.rng() % PK_EYE_RAM_WORDS)));
  }
  for (uint16_t addr : words) {
    bool error = false;
    apb.write(addr, 0xFFFFFFFFu, &error);
    b.h.check(!error, "%s: write of the RAM window at 0x%04x completed with pslverr", test, addr);
    error = false;
    value = apb.read(addr, &error);
    b.h.check(!error && value == 0, "%s: RAM window at 0x%04x reads 0x%08x (pslverr %d), expected "
              "0 without error", test, addr, value, error);
  }

  // Tracker registers kept, and TRACK.ENABLE acts as clear
  const uint32_t track = PK_TRACK(1, 3, 5, 3, 40);
  apb.wr(PK_REG_TRACK, track);
  apb.wr(PK_REG_VERIFY, 7);
  uint32_t track_rd = apb.rd(PK_REG_TRACK), verify_rd = apb.rd(PK_REG_VERIFY);
  b.h.check(track_rd == track && verify_rd == 7, "%s: TRACK 0x%x VERIFY %u, written 0x%x and 7",
            test, track_rd, verify_rd, track);
  const int   lane = static_cast<int>(args.seed % kDqLanes);
  LaneRestore old  = b.h.restored()[lane];
  LaneRestore next = open_setting(b, lane, 8, 4);
  write_shadow(b, lane, next);
  b.h.run(static_cast<uint64_t>(3 * trefi));
  b.h.check(b.watch.count(kTypeTrack) == 0,
            "%s: tracking request for an override without UPDATE_REQ, TRACK.ENABLE acts as clear",
            test);
  check_lane_regs(b, lane, old, &next, &old, test);
  quiet_since(b, from, test, "before any update");

  // A bad swap is neither verified nor rolled back
  ctrl.config().traffic = false;
  ctrl.drain();
  LaneRestore bad = old;
  bad.upper       = std::min(127, old.upper + 32);
  b.h.check(!lane_open(b, lane, bad), "%s: lane %d upper %d inside the eye", test, lane, bad.upper);
  AfeCodes expect = b.h.codes();
  apply_codes(expect, lane, bad);
  write_shadow(b, lane, bad);
  b.h.expect_swap(expect);
  size_t index = b.watch.requests.size();
  apb.wr(PK_REG_CTRL, PK_CTRL_UPDATE_REQ);
  bool swapped = b.h.run_until(
      [&] { return b.watch.requests.size() > index && b.watch.requests[index].done(); }, 3000);
  if (b.h.check(swapped, "%s: UPDATE_REQ not served", test)) {
    const Request& r    = b.watch.requests[index];
    int64_t        swap = r.fall;
    b.h.check(r.type == kTypeTrack && r.granted() && b.h.codes() == expect,
              "%s: window type %d granted %d, override swapped in %d", test, r.type, r.granted(),
              b.h.codes() == expect);
    b.h.run(static_cast<uint64_t>(4 * trefi));
    size_t refs = 0;
    for (int64_t ref : b.watch.ctrl_refs) refs += ref > swap ? 1 : 0;
    b.h.note("%s: bad upper threshold %d on lane %d swapped in at %lld, %zu refresh gaps since",
             test, bad.upper, lane, static_cast<long long>(swap), refs);
    b.h.check(refs >= 3, "%s: %zu refresh gaps after the swap", test, refs);
    b.h.check(b.h.codes() == expect, "%s: lane %d codes changed after the swap", test, lane);
    check_lane_regs(b, lane, bad, &bad, &old, test);
    quiet_since(b, swap, test, "after the bad swap");
  }

  // Back to the old value, then two swaps in a row
  expect = b.h.codes();
  apply_codes(expect, lane, old);
  write_shadow(b, lane, old);
  b.h.expect_swap(expect);
  index = b.watch.requests.size();
  apb.wr(PK_REG_CTRL, PK_CTRL_UPDATE_REQ);
  swapped = b.h.run_until(
      [&] { return b.watch.requests.size() > index && b.watch.requests[index].done(); }, 3000);
  b.h.check(swapped && b.h.codes() == expect, "%s: old value not swapped back in", test);
  set_phyupd_time(b, 1024, 16);
  check_no_verify_hold(b, (lane + 5) % kRxLanes, 16, test);
  start_traffic(b);
  b.h.run(10000);
  ctrl.config().traffic = false;
  ctrl.drain();
  b.h.check(b.watch.count(2) == 0, "%s: eye-scan request raised", test);
  check_no_tracker_flags(b, test);
  return close_update(b, test, 1000);
}

}  // namespace

const std::vector<TestInfo>& upd_tests() {
  static const std::vector<TestInfo> list = {
      {"update_cost", test_update_cost, false},
      {"update_cost_rl16", test_update_cost_rl16, false},
      {"update_timeout", test_update_timeout, false},
      {"update_denied", test_update_denied, false},
      {"late_ack_withdrawn", test_late_ack_withdrawn, true},
      {"monitor_exact", test_monitor_exact, false},
      {"monitor_saturate", test_monitor_saturate, false},
      {"monitor_ends", test_monitor_ends, false},
      {"alarm_retrain", test_alarm_retrain, false},
      {"alarm_mid_update", test_alarm_mid_update, false},
      {"alarm_in_denial", test_alarm_in_denial, false},
      {"retrain_window_clear", test_retrain_window_clear, false},
      {"dead_lane_alarm", test_dead_lane_alarm, false},
      {"escalation_long_retrain_log0", test_escalation_long_retrain_log0, false},
      {"escalation_long_retrain_log9", test_escalation_long_retrain_log9, false},
      {"escalation", test_escalation, false},
      {"escalation_idle_link", test_escalation_idle_link, false},
      {"rollback_once", test_rollback_once, false},
      {"retrain_refresh", test_retrain_refresh, false},
      {"retrain_drain", test_retrain_drain, false},
      {"probe_in_delay", test_probe_in_delay, false},
      {"gap_last_restore", test_gap_last_restore, false},
      {"probe_then_rdtr", test_probe_then_rdtr, false},
      {"update_deadline", test_update_deadline, true},
      {"update_refresh", test_update_refresh, true},
      {"update_refresh_verify", test_update_refresh_verify, true},
      {"bad_override_alarm", test_bad_override_alarm, false},
      {"both_eyes_closed", test_both_eyes_closed, false},
      {"train_min", test_train_min, false},
      {"traffic_min", test_traffic_min, false},
      {"update_min", test_update_min, false},
      {"monitor_exact_min", test_monitor_exact, false},
      {"alarm_retrain_min", test_alarm_retrain, false},
      {"absent_units_min", test_absent_units_min, false},
  };
  return list;
}

}  // namespace pk

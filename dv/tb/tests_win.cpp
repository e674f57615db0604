// ============================================================================
// tests_win.cpp : tracking-window cost and zero-valued PHYUPD fields
// ============================================================================
#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <functional>
#include <random>
#include <vector>

#include "Vpk_slice.h"
#include "ctrl.h"
#include "harness.h"
#include "pk_regs.h"
#include "tests.h"

namespace pk {

namespace {

constexpr int      kBlockedLimit = 32;  // clocks of blocked traffic, requirement 3
constexpr int      kTypeTrack    = 0;
constexpr uint32_t kIrqAll       = 0x7FFu;
constexpr uint32_t kEdcMask      = 3u << kDqLanes;
constexpr uint32_t kStreamBase   = 0x200000u;
constexpr uint32_t kResumeBase   = 0x300000u;
constexpr int      kStreamCount  = 64;
constexpr int      kHistory      = 128;  // clocks of AFE changes kept by the watch
constexpr int      kLongRefresh  = 65535;

const char* const kOpName[] = {"NOP", "RD", "WR", "REF", "MRW", "RDTR", "WRTR", "7"};

// Request hold after the swap, interface specification section 5.3
int hold_clocks(const SliceTiming& t) {
  return std::max(2, t.settle + 1 - t.cmd_delay - std::min(t.rl, t.wl));
}

// ============================================================================
// Port watch
// ============================================================================
struct Window {
  int     type           = 0;
  int64_t rise           = -1;
  int64_t grant          = -1;  // first clock with request and acknowledge high
  int64_t fall           = -1;  // first clock with the request low
  int64_t release        = -1;  // first clock with the acknowledge low from the fall on
  int64_t last_cmd       = -1;  // controller's last command before the grant
  int     last_op        = 0;
  int64_t last_rd        = -1;  // its last RD and WR before the grant
  int64_t last_wr        = -1;
  int64_t first_cmd      = -1;  // its first command from the release on
  int     first_op       = 0;
  int64_t change         = -1;  // first AFE change from the grant on
  int     change_clocks  = 0;
  int     owned_commands = 0;  // controller commands from the grant to the release
  int     refreshes      = 0;  // controller REF from the last command to the first

  bool granted() const { return grant >= 0; }
  bool done() const { return fall >= 0; }
  bool resumed() const { return first_cmd >= 0; }
  int  blocked() const {
    return last_cmd >= 0 && first_cmd >= 0 ? static_cast<int>(first_cmd - last_cmd) : -1;
  }
};

// Windows are kept in place, so a test may hold a reference to one while the
// clock runs on.
class WindowWatch {
 public:
  explicit WindowWatch(Harness& h) : h_(h) {
    windows.reserve(1 << 14);
    h.add_monitor([this] { step(); });
    h.ctrl().read_hook = [this](const ReadReturn& ret) { return check_read(ret); };
  }

  std::vector<Window>                 windows;
  std::function<void(const Window&)>  on_grant;
  int64_t                             last_ref      = -1000000;
  uint64_t                            reads_checked = 0;
  uint64_t                            writes_judged = 0;

  // RX and TX lanes whose AFE codes changed in clocks from..to
  void changed(int64_t from, int64_t to, uint32_t& rx, uint32_t& tx) const;

 private:
  struct Mark {
    int64_t  clock = -1;
    uint32_t rx    = 0;
    uint32_t tx    = 0;
  };

  void step();
  bool check_read(const ReadReturn& ret);
  void check_write(int64_t dram_clock);

  Harness&                  h_;
  std::array<Mark, kHistory> marks_{};
  std::vector<int64_t>      writes_;  // DRAM clocks of WR not yet judged
  int64_t                   last_cmd_ = -1;
  int                       last_op_  = 0;
  int64_t                   last_rd_  = -1;
  int64_t                   last_wr_  = -1;
  bool                      req_q_    = false;
};

void WindowWatch::changed(int64_t from, int64_t to, uint32_t& rx, uint32_t& tx) const {
  rx = tx = 0;
  for (int64_t clock = from; clock <= to; ++clock) {
    const Mark& mark = marks_[static_cast<size_t>(clock) % kHistory];
    if (mark.clock != clock) {
      h_.fail("watch: AFE changes of clock %lld no longer kept", static_cast<long long>(clock));
      return;
    }
    rx |= mark.rx;
    tx |= mark.tx;
  }
}

void WindowWatch::step() {
  if (h_.in_reset()) {
    req_q_ = false;
    writes_.clear();
    return;
  }
  Vpk_slice&    top   = h_.dut();
  const int64_t clock = static_cast<int64_t>(h_.now());

  // AFE changes
  Mark            mark;
  const AfeCodes& codes  = h_.codes();
  const AfeCodes* before = h_.codes_at(clock - 1);
  mark.clock             = clock;
  for (int lane = 0; before && lane < kRxLanes; ++lane) {
    if (!codes.rx_equal(*before, lane)) mark.rx |= 1u << lane;
  }
  for (int lane = 0; before && lane < kTxLanes; ++lane) {
    if (!codes.tx_equal(*before, lane)) mark.tx |= 1u << lane;
  }
  marks_[static_cast<size_t>(clock) % kHistory] = mark;

  // Handshake
  const bool req = h_.phyupd_req();
  const bool ack = top.dfi_phyupd_ack;
  if (req && !req_q_ && windows.size() < windows.capacity()) {
    Window window;
    window.rise = clock;
    window.type = h_.phyupd_type();
    windows.push_back(window);
  }
  Window* window = windows.empty() ? nullptr : &windows.back();
  if (window && req && ack && !window->granted() && !window->done()) {
    window->grant    = clock;
    window->last_cmd = last_cmd_;
    window->last_op  = last_op_;
    window->last_rd  = last_rd_;
    window->last_wr  = last_wr_;
    if (on_grant) on_grant(*window);
  }
  if (window && !req && req_q_) window->fall = clock;
  if (window && window->done() && window->release < 0 && !ack) window->release = clock;
  if (window && window->granted() && (mark.rx || mark.tx) &&
      (!window->done() || clock < window->fall + 4)) {
    if (window->change < 0) window->change = clock;
    ++window->change_clocks;
  }
  req_q_ = req;

  // Controller commands
  const int op = top.dfi_cmd_valid ? static_cast<int>(top.dfi_cmd_op) : static_cast<int>(kOpNop);
  if (op != kOpNop && op != 7) {
    if (window && window->granted() && window->release < 0) ++window->owned_commands;
    if (window && window->release >= 0 && !window->resumed()) {
      window->first_cmd = clock;
      window->first_op  = op;
    }
    if (op == kOpRef) {
      last_ref = clock;
      if (window && !window->resumed()) ++window->refreshes;
    }
    if (op == kOpRd) last_rd_ = clock;
    if (op == kOpWr) last_wr_ = clock;
    last_cmd_ = clock;
    last_op_  = op;
  }

  // Write bursts, judged once their CRC word has been sampled
  if (top.dram_cmd_valid && top.dram_cmd_op == kOpWr) writes_.push_back(clock);
  const int tail = h_.dram().wl() + h_.dram().wcrcl() + 2;
  while (!writes_.empty() && writes_.front() + tail <= clock) {
    check_write(writes_.front());
    writes_.erase(writes_.begin());
  }
}

// The interval after the pin interval counts too, because a lane with late
// skew still samples the burst there.
bool WindowWatch::check_read(const ReadReturn& ret) {
  const int     settle   = h_.timing().settle;
  const int64_t interval = ret.dram_clock + h_.dram().rl();
  if (!ret.known) {
    h_.fail("read of 0x%x (RD at %lld) from an address the controller never wrote", ret.addr,
            static_cast<long long>(ret.issue));
    return true;
  }
  uint32_t rx = 0, tx = 0;
  changed(interval - settle + 1, interval + 1, rx, tx);
  const AfeCodes* codes = h_.codes_at(interval);
  if (rx || !codes || !h_.all_rx_open(*codes)) {
    h_.fail("read of 0x%x (RD at %lld, pins in clock %lld): RX lanes 0x%05x changed within "
            "SETTLE %d clocks of its interval%s",
            ret.addr, static_cast<long long>(ret.issue), static_cast<long long>(interval), rx,
            settle, codes && !h_.all_rx_open(*codes) ? ", eye closed at its settings" : "");
    return true;
  }
  ++reads_checked;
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

void WindowWatch::check_write(int64_t dram_clock) {
  const int     settle = h_.timing().settle;
  const int64_t word   = dram_clock + h_.dram().wl() - 1;
  const int64_t crc    = dram_clock + h_.dram().wl() + h_.dram().wcrcl();
  uint32_t      rx = 0, tx = 0, unused = 0;
  changed(word - settle + 1, word + 1, rx, tx);
  changed(crc - settle + 1, crc + 1, rx, unused);
  rx &= kEdcMask;
  ++writes_judged;
  h_.check(!rx && !tx,
           "WR of DRAM clock %lld: TX lanes 0x%04x changed within SETTLE %d clocks of its data "
           "word (clock %lld) or EDC lanes 0x%05x of its CRC word (clock %lld)",
           static_cast<long long>(dram_clock), tx, settle, static_cast<long long>(word), rx,
           static_cast<long long>(crc));
}

// ============================================================================
// Bench
// ============================================================================
struct Bench {
  explicit Bench(const TestArgs& args)
      : h(HarnessConfig::seeded(args.seed)), watch(h), rng(args.seed * 6151 + 29) {}

  Harness         h;
  WindowWatch     watch;
  std::mt19937_64 rng;

  Apb&        apb() { return h.apb(); }
  Controller& ctrl() { return h.ctrl(); }
  int64_t     now() const { return static_cast<int64_t>(h.now()); }
};

// Reset, timing, tracking off and a restore at the channel's centres
void bring_up(Bench& b, const SliceTiming& timing, int gate, const char* test) {
  b.h.timing() = timing;
  b.h.reset();
  b.h.program_timing();
  uint32_t word = b.apb().rd(PK_REG_TIMING);
  uint32_t want = PK_TIMING(timing.cmd_delay, timing.rl, timing.wl, timing.wcrcl, timing.settle);
  if (!b.h.check(word == want, "%s: TIMING reads 0x%08x after writing 0x%08x", test, word, want)) {
    throw TestAbort("timing refused");
  }
  b.h.disable_tracking();
  b.h.restore_analytic(gate);
  b.h.check(b.h.restored_gate() == gate, "%s: LATENCY.GATE %d after a restore with GATE %d", test,
            b.h.restored_gate(), gate);
  b.apb().wr(PK_REG_IRQ_ENABLE, kIrqAll);
}

void set_phyupd(Bench& b, int timeout, int deadline, int ack_latency, const char* test) {
  uint32_t word = PK_PHYUPD(timeout, deadline, ack_latency);
  b.apb().wr(PK_REG_PHYUPD, word);
  uint32_t back = b.apb().rd(PK_REG_PHYUPD);
  b.h.check(back == word, "%s: PHYUPD reads 0x%08x after writing 0x%08x", test, back, word);
  b.ctrl().config().resp_timeout = timeout;
  b.ctrl().config().ack_latency  = ack_latency;
}

void set_phyupd_time(Bench& b, int backoff, int min_interval) {
  b.apb().wr(PK_REG_PHYUPD_TIME, PK_PHYUPD_TIME(backoff, min_interval));
}

uint32_t irq_status(Bench& b) { return b.apb().rd(PK_REG_IRQ_STATUS); }
void     clear_irq(Bench& b) { b.apb().wr(PK_REG_IRQ_STATUS, 0xFFFFFFFFu); }

// Every stream address written, then the bus left idle
void fill_stream(Bench& b) {
  Controller& ctrl = b.ctrl();
  for (int i = 0; i < kStreamCount; ++i) {
    ctrl.write(kStreamBase + 64u * static_cast<uint32_t>(i), ctrl.random_burst());
  }
  ctrl.drain();
}

void start_stream(Bench& b, int op) {
  CtrlConfig& config  = b.ctrl().config();
  config.stream_base  = kStreamBase;
  config.stream_count = kStreamCount;
  config.stream       = op;
}

// Window `index` ended, and resumed when asked
const Window* wait_window(Bench& b, size_t index, bool resume, uint64_t limit) {
  auto& windows = b.watch.windows;
  bool  ended   = b.h.run_until(
      [&] {
        if (windows.size() <= index) return false;
        const Window& w = windows[index];
        return resume ? w.resumed() : w.release >= 0;
      },
      limit);
  return ended ? &windows[index] : nullptr;
}

// ============================================================================
// Lane settings
// ============================================================================
uint32_t rx_word(const LaneRestore& s) { return PK_LN_RX(s.read_phase, s.upper, s.lower); }

void write_shadow(Bench& b, int lane, const LaneRestore& s) {
  b.apb().lane_wr(lane, PK_LN_SHADOW_RX, rx_word(s));
  if (lane < kTxLanes) b.apb().lane_wr(lane, PK_LN_SHADOW_TX, static_cast<uint32_t>(s.write_phase));
}

void apply_codes(AfeCodes& codes, int lane, const LaneRestore& s) {
  codes.rx_pi[lane] = static_cast<uint8_t>(s.read_phase & 63);
  codes.upper[lane] = static_cast<uint8_t>(s.upper);
  codes.lower[lane] = static_cast<uint8_t>(s.lower);
  if (lane < kTxLanes) codes.tx_pi[lane] = static_cast<uint8_t>(s.write_phase & 63);
}

// Open setting near the centre, both PI codes moved
LaneRestore nearby_setting(Bench& b, int lane) {
  const LaneRestore& centre = b.h.restored()[lane];
  Channel&           ch     = b.h.channel();
  auto               draw   = [&](int span) {
    int value = static_cast<int>(b.rng() % static_cast<uint64_t>(2 * span)) - span;
    return value >= 0 ? value + 1 : value;
  };
  for (int attempt = 0; attempt < 64; ++attempt) {
    LaneRestore s = centre;
    s.read_phase += draw(attempt < 32 ? 4 : 2);
    s.upper += draw(2);
    s.lower += draw(2);
    if (lane < kTxLanes) s.write_phase += draw(attempt < 32 ? 4 : 2);
    bool open = ch.rx_open(lane, s.read_phase, b.h.timing().rl, b.h.restored_gate(), s.upper,
                           s.lower);
    if (open && (lane >= kTxLanes || ch.tx_open(lane, s.write_phase))) return s;
  }
  b.h.fail("no open setting near the centre of lane %d", lane);
  throw TestAbort("no open setting");
}

// Two open settings per lane, swapped in turn
class Overrides {
 public:
  explicit Overrides(Bench& b) : b_(b), live_(b.h.restored()) {
    for (int lane = 0; lane < kRxLanes; ++lane) other_[lane] = nearby_setting(b, lane);
  }

  // Shadow of two lanes moved, codes a swap must give
  AfeCodes next(int round) {
    AfeCodes expect = b_.h.codes();
    lanes_          = {round % kRxLanes, (7 * round + 3) % kRxLanes};
    if (lanes_[0] == lanes_[1]) lanes_.pop_back();
    for (int lane : lanes_) {
      std::swap(live_[lane], other_[lane]);
      write_shadow(b_, lane, live_[lane]);
      apply_codes(expect, lane, live_[lane]);
    }
    return expect;
  }

  // Any DQ lane with a non-zero TX symbol delay in live
  bool symbol_delay() const {
    for (int lane = 0; lane < kTxLanes; ++lane) {
      if (live_[lane].write_phase >> 6) return true;
    }
    return false;
  }

  // Live, previous and shadow registers of the lanes of the last change
  void check_registers(const char* test, bool swapped) {
    for (int lane : lanes_) {
      const LaneRestore& fresh = live_[lane];
      const LaneRestore& old   = other_[lane];
      uint32_t live  = b_.apb().lane_rd(lane, PK_LN_LIVE_RX);
      uint32_t prev  = b_.apb().lane_rd(lane, PK_LN_PREV_RX);
      uint32_t shadw = b_.apb().lane_rd(lane, PK_LN_SHADOW_RX);
      uint32_t want  = rx_word(swapped ? fresh : old);
      b_.h.check(live == want, "%s: lane %d LIVE_RX 0x%08x, expected 0x%08x", test, lane, live,
                 want);
      b_.h.check(shadw == rx_word(fresh), "%s: lane %d SHADOW_RX 0x%08x, expected 0x%08x", test,
                 lane, shadw, rx_word(fresh));
      if (swapped) {
        b_.h.check(prev == rx_word(old), "%s: lane %d PREV_RX 0x%08x, expected 0x%08x", test, lane,
                   prev, rx_word(old));
      }
      if (lane >= kTxLanes) continue;
      uint32_t tx      = PK_LN_TX_PHASE(b_.apb().lane_rd(lane, PK_LN_LIVE_TX));
      uint32_t tx_want = static_cast<uint32_t>(swapped ? fresh.write_phase : old.write_phase);
      b_.h.check(tx == tx_want, "%s: lane %d LIVE_TX %u, expected %u", test, lane, tx, tx_want);
    }
  }

 private:
  Bench&                            b_;
  std::array<LaneRestore, kRxLanes> live_;
  std::array<LaneRestore, kRxLanes> other_;
  std::vector<int>                  lanes_;
};

// ============================================================================
// Closing checks
// ============================================================================
void check_clean_link(Bench& b, const char* test) {
  for (uint16_t reg : {PK_REG_CRC_RD0, PK_REG_CRC_RD1, PK_REG_CRC_WR0, PK_REG_CRC_WR1}) {
    uint32_t value = b.apb().rd(reg);
    b.h.check(value == 0, "%s: CRC counter 0x%03x reads %u, expected 0", test, reg, value);
  }
  for (int lane = 0; lane < kRxLanes; ++lane) {
    uint32_t value = b.apb().lane_rd(lane, PK_LN_ILLEGAL);
    b.h.check(value == 0, "%s: lane %d ILLEGAL reads %u, expected 0", test, lane, value);
  }
}

// No interrupt but those allowed, PROTO clear, clean link, every read back
int close_test(Bench& b, const char* test, uint32_t allowed_irq, uint64_t min_reads) {
  Controller& ctrl = b.ctrl();
  ctrl.config().stream  = kOpNop;
  ctrl.config().traffic = false;
  ctrl.drain();
  uint32_t irq   = irq_status(b) & ~(PK_IRQ_TRAIN_DONE | allowed_irq);
  uint32_t proto = b.apb().rd(PK_REG_PROTO);
  b.h.check(irq == 0 && proto == 0, "%s: IRQ_STATUS bits 0x%03x and PROTO 0x%x set", test, irq,
            proto);
  check_clean_link(b, test);
  b.h.check(b.watch.reads_checked >= min_reads && ctrl.reads() == b.watch.reads_checked,
            "%s: %llu of %llu reads checked, expected all and at least %llu", test,
            static_cast<unsigned long long>(b.watch.reads_checked),
            static_cast<unsigned long long>(ctrl.reads()),
            static_cast<unsigned long long>(min_reads));
  size_t granted = 0;
  for (const Window& w : b.watch.windows) granted += w.granted() ? 1 : 0;
  b.h.note("%s: %llu RD, %llu WR, %llu REF, %llu reads checked, %llu writes judged, %zu "
           "requests, %zu granted",
           test, static_cast<unsigned long long>(ctrl.reads()),
           static_cast<unsigned long long>(ctrl.writes()),
           static_cast<unsigned long long>(ctrl.refreshes()),
           static_cast<unsigned long long>(b.watch.reads_checked),
           static_cast<unsigned long long>(b.watch.writes_judged), b.watch.windows.size(),
           granted);
  b.h.finish();
  return b.h.errors();
}

// ============================================================================
// update_cost_max, update_cost_max_write, update_cost_settle
// ============================================================================
struct CostCase {
  SliceTiming timing;
  int         gate;
  int         stream;        // RD or WR in every clock the controller owns the bus
  bool        resume_write;  // a WR as the first command after every other window
};

SliceTiming make_timing(int cmd_delay, int rl, int wl, int wcrcl, int settle) {
  SliceTiming t;
  t.cmd_delay = cmd_delay;
  t.rl        = rl;
  t.wl        = wl;
  t.wcrcl     = wcrcl;
  t.settle    = settle;
  return t;
}

// Distance L - c from a burst's DRAM port clock to its last held clock
int held_distance(const SliceTiming& t, int gate, int op, bool symbol_delay) {
  if (op == kOpRd) return std::max(t.rl + 1, gate - 5);
  int dq  = t.wl + (symbol_delay ? 3 : 2);
  int edc = std::max(t.wl + t.wcrcl + 1, t.wl + t.wcrcl - t.rl + gate - 5);
  return std::max(dq, edc);
}

// Swap clock, fall and blocked clocks of a window by the interface
// specification, section 5.3, from the controller's commands before the grant
struct WindowCost {
  int64_t swap    = -1;
  int64_t fall    = -1;
  int     blocked = -1;
};

WindowCost spec_cost(const SliceTiming& t, int gate, bool symbol_delay, const Window& w) {
  WindowCost cost;
  cost.swap = w.grant + 1;
  if (w.last_rd >= 0) {
    int64_t port = w.last_rd + 1 + t.cmd_delay;
    cost.swap    = std::max(cost.swap, port + held_distance(t, gate, kOpRd, symbol_delay) - 1);
  }
  if (w.last_wr >= 0) {
    int64_t port = w.last_wr + 1 + t.cmd_delay;
    cost.swap    = std::max(cost.swap, port + held_distance(t, gate, kOpWr, symbol_delay) - 1);
  }
  cost.fall    = cost.swap + hold_clocks(t) + 1;
  cost.blocked = static_cast<int>(cost.fall - std::max(w.last_cmd, w.rise - 1));
  return cost;
}

// The same for a burst `op` in the clock before the grant
int rule_cost(const CostCase& c, int op, bool symbol_delay) {
  const SliceTiming& t = c.timing;
  return t.cmd_delay + held_distance(t, c.gate, op, symbol_delay) + hold_clocks(t) + 1;
}

// UPDATE_REQ is written only between the controller's refresh gaps, so that
// no REF falls inside a window.
int run_cost(const TestArgs& args, const CostCase& c, int updates, const char* test) {
  Bench b(args);
  bring_up(b, c.timing, c.gate, test);
  const SliceTiming& t = b.h.timing();
  set_phyupd_time(b, 1024, 16);
  Controller& ctrl         = b.ctrl();
  ctrl.config().grant       = Grant::Late;
  ctrl.config().grant_delay = 1;
  ctrl.config().release     = 0;
  Overrides overrides(b);

  if (c.stream == kOpRd) fill_stream(b);
  start_stream(b, c.stream);
  int resume_writes = 0;
  b.watch.on_grant  = [&](const Window& w) {
    size_t index = static_cast<size_t>(&w - b.watch.windows.data());
    if (!c.resume_write || index % 2 == 0) return;
    uint32_t slot = static_cast<uint32_t>(resume_writes++ % kStreamCount);
    ctrl.write(kResumeBase + 64u * slot, ctrl.random_burst());
  };
  b.h.run(200);
  clear_irq(b);

  const bool first_delay = overrides.symbol_delay();
  int        swaps = 0, inexact = 0;
  for (int update = 0; update < updates; ++update) {
    bool away = b.h.run_until(
        [&] {
          int64_t since = b.now() - b.watch.last_ref;
          return !b.h.phyupd_req() && since > t.trfc + 20 && since < t.trefi - 300;
        },
        static_cast<uint64_t>(2 * t.trefi));
    if (!b.h.check(away, "%s: no clock away from refresh before update %d", test, update)) break;

    const bool symbol_delay = overrides.symbol_delay();
    AfeCodes   expect       = overrides.next(update);
    b.h.expect_swap(expect);
    size_t index = b.watch.windows.size();
    b.apb().wr(PK_REG_CTRL, PK_CTRL_UPDATE_REQ);
    const Window* w = wait_window(b, index, true, 2000);
    if (!b.h.check(w != nullptr, "%s: update %d not requested and ended within 2000 clocks", test,
                   update)) {
      break;
    }
    bool swapped = w->type == kTypeTrack && w->granted() && w->change_clocks == 1 &&
                   b.h.codes() == expect;
    b.h.check(swapped, "%s: update %d (request %lld, grant %lld, fall %lld) type %d ended with "
              "%d AFE change clocks, expected one swap to the overrides",
              test, update, static_cast<long long>(w->rise), static_cast<long long>(w->grant),
              static_cast<long long>(w->fall), w->type, w->change_clocks);
    swaps += swapped ? 1 : 0;

    // The stimulus the bound is stated for
    bool expected_op = c.resume_write && index % 2 == 1 ? w->first_op == kOpWr
                                                        : w->first_op == c.stream;
    b.h.check(w->last_cmd == w->grant - 1 && w->last_op == c.stream && w->release == w->fall &&
                  w->first_cmd == w->release && expected_op && w->owned_commands == 0 &&
                  w->refreshes == 0,
              "%s: update %d: controller %s at %lld, grant %lld, fall %lld, acknowledge low %lld, "
              "%s at %lld, %d commands while the slice owned the bus, %d REF",
              test, update, kOpName[w->last_op & 7], static_cast<long long>(w->last_cmd),
              static_cast<long long>(w->grant), static_cast<long long>(w->fall),
              static_cast<long long>(w->release), kOpName[w->first_op & 7],
              static_cast<long long>(w->first_cmd), w->owned_commands, w->refreshes);
    if (update % 10 == 0) overrides.check_registers(test, swapped);

    // Swap clock, fall and blocked clocks exactly as specified
    WindowCost cost = spec_cost(t, c.gate, symbol_delay, *w);
    bool       exact = w->change == cost.swap + 2 && w->fall == cost.fall &&
                 w->blocked() == cost.blocked;
    inexact += exact ? 0 : 1;
    b.h.check(exact, "%s: update %d: AFE change %lld, fall %lld, %d blocked clocks, specified "
              "%lld, %lld and %d (swap clock %lld)",
              test, update, static_cast<long long>(w->change), static_cast<long long>(w->fall),
              w->blocked(), static_cast<long long>(cost.swap + 2),
              static_cast<long long>(cost.fall), cost.blocked, static_cast<long long>(cost.swap));
  }

  // Blocked traffic per window
  int    worst = -1, over = 0, windows = 0;
  double total = 0;
  const Window* worst_window = nullptr;
  for (const Window& w : b.watch.windows) {
    if (w.type != kTypeTrack || !w.granted() || !w.resumed()) continue;
    int blocked = w.blocked();
    if (blocked > worst) {
      worst        = blocked;
      worst_window = &w;
    }
    over += blocked > kBlockedLimit ? 1 : 0;
    total += blocked;
    ++windows;
  }
  b.h.note("%s: CMD_DELAY %d, RL %d, WL %d, WCRCL %d, SETTLE %d, GATE %d, H %d, %s stream%s", test,
           t.cmd_delay, t.rl, t.wl, t.wcrcl, t.settle, c.gate, hold_clocks(t),
           kOpName[c.stream & 7], c.resume_write ? ", WR first after every other window" : "");
  b.h.note("%s: %d windows, %d swaps, blocked clocks max %d mean %.1f, bound %d, %d over", test,
           windows, swaps, worst, windows ? total / windows : 0.0, kBlockedLimit, over);
  b.h.note("%s: specified cost %d blocked clocks, %d of %d windows off it", test,
           rule_cost(c, c.stream, first_delay), inexact, windows);
  if (worst_window) {
    const Window& w = *worst_window;
    b.h.note("%s: worst window: %s at %lld, request %lld, grant %lld, AFE change %lld, fall %lld, "
             "%s at %lld",
             test, kOpName[w.last_op & 7], static_cast<long long>(w.last_cmd),
             static_cast<long long>(w.rise), static_cast<long long>(w.grant),
             static_cast<long long>(w.change), static_cast<long long>(w.fall),
             kOpName[w.first_op & 7], static_cast<long long>(w.first_cmd));
  }
  b.h.check(windows == updates && swaps == updates, "%s: %d windows and %d swaps of %d updates",
            test, windows, swaps, updates);
  b.h.check(b.h.update_timeouts() == 0, "%s: %llu requests withdrawn", test,
            static_cast<unsigned long long>(b.h.update_timeouts()));
  b.h.check(over == 0, "%s: %d of %d windows blocked traffic for more than %d clocks, the worst "
            "%d", test, over, windows, kBlockedLimit, worst);

  // Everything written reads back
  ctrl.config().stream = kOpNop;
  b.watch.on_grant     = nullptr;
  for (int i = 0; i < kStreamCount; ++i) {
    uint32_t stream = kStreamBase + 64u * static_cast<uint32_t>(i);
    uint32_t resume = kResumeBase + 64u * static_cast<uint32_t>(i);
    if (c.stream == kOpWr && ctrl.written(stream)) ctrl.read(stream);
    if (ctrl.written(resume)) ctrl.read(resume);
  }
  uint64_t min_reads = c.stream == kOpRd ? 20 * static_cast<uint64_t>(updates) : kStreamCount;
  return close_test(b, test, 0, min_reads);
}

constexpr int kCostUpdates = 60;

int test_update_cost_max(const TestArgs& args) {
  CostCase c{make_timing(8, 16, 8, 4, 4), 21, kOpRd, false};
  return run_cost(args, c, kCostUpdates, "update_cost_max");
}

// WCRCL 4, and 8 for seed 2
int test_update_cost_max_write(const TestArgs& args) {
  CostCase c{make_timing(8, 16, 8, args.seed == 2 ? 8 : 4, 4), 21, kOpWr, false};
  return run_cost(args, c, kCostUpdates, "update_cost_max_write");
}

// H = 11 at three latency sets. Every other window is followed by a WR,
// because a write reaches its pins soonest.
int test_update_cost_settle(const TestArgs& args) {
  CostCase c{make_timing(3, 16, 2, 8, 15), 21, kOpRd, true};
  if (args.seed == 2) c = CostCase{make_timing(1, 16, 4, 4, 15), 21, kOpRd, true};
  if (args.seed == 3) c = CostCase{make_timing(1, 4, 4, 4, 15), 9, kOpRd, true};
  return run_cost(args, c, kCostUpdates, "update_cost_settle");
}

// ============================================================================
// update_timeout_zero
// ============================================================================
int test_update_timeout_zero(const TestArgs& args) {
  const char* test = "update_timeout_zero";
  Bench       b(args);
  SliceTiming timing = make_timing(4, 8, 2, 4, 4);
  timing.trefi       = kLongRefresh;
  bring_up(b, timing, timing.rl + 5, test);
  const int kAck = 4, kBackoff = 300, kRounds = 3;
  set_phyupd(b, 0, 64, kAck, test);
  set_phyupd_time(b, kBackoff, 16);
  Controller& ctrl          = b.ctrl();
  ctrl.config().grant       = Grant::Deny;
  ctrl.config().traffic     = true;
  ctrl.config().refresh     = false;
  b.h.run_until([&] { return ctrl.writes() >= 32; }, 2000);
  b.h.run(300);

  Overrides overrides(b);
  AfeCodes  old_codes = b.h.codes();
  AfeCodes  new_codes = overrides.next(static_cast<int>(args.seed));
  clear_irq(b);
  size_t first = b.watch.windows.size();
  b.apb().wr(PK_REG_CTRL, PK_CTRL_UPDATE_REQ);

  // Withdrawals at RESP_TIMEOUT 0, then at 1
  std::vector<int64_t> high, gaps;
  for (int round = 0; round < 2 * kRounds; ++round) {
    const int     timeout = round < kRounds ? 0 : 1;
    size_t        index   = first + static_cast<size_t>(round);
    const Window* w       = wait_window(b, index, false, kBackoff + 600);
    if (!b.h.check(w != nullptr, "%s: request %d at RESP_TIMEOUT %d not raised and withdrawn",
                   test, round, timeout)) {
      break;
    }
    b.h.note("%s: RESP_TIMEOUT %d: request %lld, withdrawn %lld", test, timeout,
             static_cast<long long>(w->rise), static_cast<long long>(w->fall));
    high.push_back(w->fall - w->rise);
    b.h.check(w->type == kTypeTrack && !w->granted() && w->fall - w->rise == 1,
              "%s: RESP_TIMEOUT %d: request %d of type %d, granted %d, high %lld clocks, "
              "expected a withdrawal after 1",
              test, timeout, round, w->type, w->granted(), static_cast<long long>(w->fall - w->rise));
    if (round > 0) {
      int64_t gap = w->rise - b.watch.windows[index - 1].fall;
      gaps.push_back(gap);
      b.h.check(gap >= kAck + kBackoff - 1 && gap <= kAck + kBackoff + 2,
                "%s: RESP_TIMEOUT %d: retry %lld clocks after the withdrawal, ACK_LATENCY + "
                "BACKOFF = %d",
                test, timeout, static_cast<long long>(gap), kAck + kBackoff);
    }
    b.h.run(4);
    b.h.check(b.h.codes() == old_codes, "%s: AFE codes changed by withdrawn request %d", test,
              round);
    uint32_t irq = irq_status(b);
    b.h.check(irq & PK_IRQ_UPD_TIMEOUT, "%s: withdrawal %d raised no UPD_TIMEOUT (0x%03x)", test,
              round, irq);
    b.h.check(b.h.irq(), "%s: irq low with UPD_TIMEOUT enabled", test);
    b.apb().wr(PK_REG_IRQ_STATUS, PK_IRQ_UPD_TIMEOUT);
    overrides.check_registers(test, false);
    if (round == kRounds - 1) set_phyupd(b, 1, 64, kAck, test);
  }
  bool alike = high.size() == 2 * kRounds &&
               std::all_of(high.begin(), high.end(), [&](int64_t v) { return v == high[0]; }) &&
               std::all_of(gaps.begin(), gaps.end(), [&](int64_t v) { return v == gaps[0]; });
  b.h.check(alike, "%s: requests and retries at RESP_TIMEOUT 0 differ from those at 1", test);

  // A grant in the clock the request rises, the timeout clock of a value of 1
  set_phyupd(b, 0, 64, kAck, test);
  ctrl.config().grant = Grant::Prompt;
  b.h.expect_swap(new_codes);
  size_t        index = first + 2 * kRounds;
  const Window* w     = wait_window(b, index, false, kBackoff + 600);
  if (b.h.check(w != nullptr, "%s: no request after the withdrawals", test)) {
    b.h.note("%s: request %lld granted %lld, fell %lld", test, static_cast<long long>(w->rise),
             static_cast<long long>(w->grant), static_cast<long long>(w->fall));
    b.h.check(w->granted() && w->grant == w->rise && b.h.codes() == new_codes,
              "%s: grant in the rise clock %lld not taken and swapped (grant %lld)", test,
              static_cast<long long>(w->rise), static_cast<long long>(w->grant));
    b.h.run(8);
    b.h.check(!(irq_status(b) & PK_IRQ_UPD_TIMEOUT), "%s: UPD_TIMEOUT raised by a granted request",
              test);
    overrides.check_registers(test, true);
  }
  b.h.run(500);
  return close_test(b, test, 0, 100);
}

// ============================================================================
// update_deadline_zero
// ============================================================================
int run_deadline_zero(const TestArgs& args, bool reads, const char* test) {
  Bench       b(args);
  SliceTiming timing = make_timing(4, 8, 2, 4, 4);
  timing.trefi       = kLongRefresh;
  bring_up(b, timing, timing.rl + 5, test);
  const int kBackoff = 200, kRounds = 3;
  set_phyupd(b, 256, 0, 0, test);
  set_phyupd_time(b, kBackoff, 16);
  Controller& ctrl      = b.ctrl();
  ctrl.config().grant   = Grant::Prompt;
  ctrl.config().release = 0;
  ctrl.config().refresh = false;
  if (reads) {
    fill_stream(b);
    start_stream(b, kOpRd);
  }
  b.h.run(200);
  Overrides overrides(b);
  clear_irq(b);

  // Change, fall and retry of each window, counted from its grant
  const int                           hold = hold_clocks(b.h.timing());
  std::vector<std::array<int64_t, 3>> shapes;
  AfeCodes                            expect, before;
  size_t                              index = 0;
  for (int round = 0; round < 2 * kRounds; ++round) {
    const int value = round < kRounds ? 0 : 1;
    if (round == kRounds) set_phyupd(b, 256, 1, 1, test);

    // One request retried under reads, one a round when idle
    if (!reads || round == 0) {
      before = b.h.codes();
      expect = overrides.next(round);
      if (!reads) b.h.expect_swap(expect);
      index = b.watch.windows.size();
      b.apb().wr(PK_REG_CTRL, PK_CTRL_UPDATE_REQ);
    } else {
      ++index;
    }
    const Window* w = wait_window(b, index, false, kBackoff + 600);
    if (!b.h.check(w != nullptr, "%s: WIN_DEADLINE %d: window %d not requested and ended", test,
                   value, round)) {
      break;
    }
    b.h.note("%s: WIN_DEADLINE %d, ACK_LATENCY %d: request %lld, grant %lld, AFE change %lld, "
             "fall %lld",
             test, value, value, static_cast<long long>(w->rise), static_cast<long long>(w->grant),
             static_cast<long long>(w->change), static_cast<long long>(w->fall));
    b.h.check(w->type == kTypeTrack && w->granted() && w->grant == w->rise,
              "%s: window %d of type %d not granted in its rise clock", test, round, w->type);
    b.h.run(4);
    uint32_t irq = irq_status(b);
    clear_irq(b);

    if (reads) {
      // Deadline in the clock after the grant, request low in the next
      b.h.check(w->fall == w->grant + 2 && w->change_clocks == 0 && b.h.codes() == before,
                "%s: WIN_DEADLINE %d: window %d fell %lld clocks after the grant with %d AFE "
                "change clocks, expected 2 and none",
                test, value, round, static_cast<long long>(w->fall - w->grant), w->change_clocks);
      b.h.check(irq & PK_IRQ_UPD_DEADLINE,
                "%s: WIN_DEADLINE %d: window %d raised no UPD_DEADLINE (0x%03x)", test, value,
                round, irq);
      overrides.check_registers(test, false);
      int64_t gap = round == 0 ? 0 : w->rise - b.watch.windows[index - 1].fall;
      if (round > 0) {
        b.h.check(gap >= kBackoff && gap <= 1 + kBackoff + 2,
                  "%s: WIN_DEADLINE %d: retry %lld clocks after the fall, ACK_LATENCY + BACKOFF "
                  "= %d",
                  test, value, static_cast<long long>(gap), 1 + kBackoff);
      }
      shapes.push_back({w->change, w->fall - w->grant, gap});
      continue;
    }

    // Swap in the clock after the grant, AFE change two clocks later, hold H
    b.h.check(w->change == w->grant + 3 && w->change_clocks == 1 &&
                  w->fall == w->grant + 1 + hold + 1 && b.h.codes() == expect,
              "%s: WIN_DEADLINE %d: window %d changed the AFE codes %lld clocks and fell %lld "
              "clocks after the grant (%d change clocks), expected 3 and %d",
              test, value, round, static_cast<long long>(w->change - w->grant),
              static_cast<long long>(w->fall - w->grant), w->change_clocks, hold + 2);
    b.h.check(!(irq & PK_IRQ_UPD_DEADLINE), "%s: WIN_DEADLINE %d: window %d raised UPD_DEADLINE",
              test, value, round);
    overrides.check_registers(test, true);
    shapes.push_back({w->change - w->grant, w->fall - w->grant, 0});
    b.h.run(20);
  }
  bool alike = shapes.size() == 2 * kRounds;
  for (size_t n = 1; alike && n < shapes.size(); ++n) {
    alike = shapes[n][0] == shapes[0][0] && shapes[n][1] == shapes[0][1] &&
            (n == 1 || shapes[n][2] == shapes[1][2]);
  }
  b.h.check(alike, "%s: windows at WIN_DEADLINE 0 and ACK_LATENCY 0 differ from those at 1",
            test);

  // With the reads stopped the next retry swaps the overrides in
  if (reads) {
    b.h.expect_swap(expect);
    ctrl.config().stream = kOpNop;
    const Window* w      = wait_window(b, index + 1, false, kBackoff + 600);
    if (b.h.check(w != nullptr, "%s: no retry after the reads stopped", test)) {
      b.h.check(w->granted() && w->change_clocks == 1 && b.h.codes() == expect,
                "%s: retry of %lld with the bus idle not swapped", test,
                static_cast<long long>(w->rise));
      b.h.run(4);
      overrides.check_registers(test, true);
    }
  }
  b.h.run(200);
  return close_test(b, test, 0, reads ? 200 : 0);
}

// Seed 2 leaves the bus idle
int test_update_deadline_zero(const TestArgs& args) {
  return run_deadline_zero(args, args.seed != 2, "update_deadline_zero");
}

}  // namespace

const std::vector<TestInfo>& win_tests() {
  static const std::vector<TestInfo> list = {
      {"update_cost_max", test_update_cost_max, false},
      {"update_cost_max_write", test_update_cost_max_write, false},
      {"update_cost_settle", test_update_cost_settle, false},
      {"update_timeout_zero", test_update_timeout_zero, false},
      {"update_deadline_zero", test_update_deadline_zero, false},
  };
  return list;
}

}  // namespace pk

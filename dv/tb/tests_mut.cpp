// ============================================================================
// tests_mut.cpp : tracker tests for single-line faults
// ============================================================================
#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <vector>

#include "Vpk_slice.h"
#include "ctrl.h"
#include "harness.h"
#include "pk_regs.h"
#include "tests.h"

namespace pk {

const std::vector<TestInfo>& mut_tests();

namespace {

constexpr uint32_t kIrqAll        = 0x7FFu;
constexpr uint64_t kTrainWatchdog = 600000;
constexpr uint64_t kTrainLimit    = 420000;

// ============================================================================
// Bench
// ============================================================================
// Controller REFs, falls of the update request and receive-side AFE code
// changes as the ports show them
struct Bench {
  explicit Bench(const TestArgs& args) : h(config(args)) {
    h.add_monitor([this] { step(); });
  }

  static HarnessConfig config(const TestArgs& args) {
    HarnessConfig config = HarnessConfig::seeded(args.seed);
    config.watchdog      = 1000000;
    return config;
  }

  void step() {
    Vpk_slice& top   = h.dut();
    int64_t    clock = now();
    if (h.in_reset()) {
      req_q = false;
      return;
    }
    if (top.dfi_cmd_valid && top.dfi_cmd_op == kOpRef) refs.push_back(clock);

    bool req = h.phyupd_req();
    if (!req && req_q) falls.push_back(clock);
    req_q = req;

    const AfeCodes& codes = h.codes();
    for (int lane = 0; lane < kRxLanes; ++lane) {
      if (have_codes && !codes.rx_equal(last_codes, lane)) rx_changes[lane].push_back(clock);
    }
    last_codes = codes;
    have_codes = true;
  }

  int64_t now() const { return static_cast<int64_t>(h.now()); }
  Apb&    apb() { return h.apb(); }

  // First controller REF after a clock, or -1
  int64_t ref_after(int64_t clock) const {
    auto it = std::upper_bound(refs.begin(), refs.end(), clock);
    return it == refs.end() ? -1 : *it;
  }

  Harness              h;
  std::vector<int64_t> refs;
  std::vector<int64_t> falls;
  bool                 req_q = false;
  AfeCodes             last_codes;
  bool                 have_codes = false;
  std::array<std::vector<int64_t>, kRxLanes> rx_changes;
};

bool bring_up(Bench& b, const char* test) {
  b.h.reset();
  b.h.program_timing();
  b.apb().wr(PK_REG_IRQ_ENABLE, kIrqAll);
  if (!b.h.train(test, kTrainWatchdog, kTrainLimit)) return false;
  uint32_t pass = b.apb().rd(PK_REG_LANE_PASS);
  return b.h.check(pass == (1u << kRxLanes) - 1, "%s: LANE_PASS 0x%05x after training", test,
                   pass);
}

uint32_t irq_status(Bench& b) { return b.apb().rd(PK_REG_IRQ_STATUS); }
void     clear_irq(Bench& b) { b.apb().wr(PK_REG_IRQ_STATUS, 0xFFFFFFFFu); }

// Runs to a clock well away from the controller's refresh gaps with no
// request high
bool wait_between_gaps(Bench& b) {
  const int trfc = b.h.timing().trfc, trefi = b.h.timing().trefi;
  return b.h.run_until(
      [&] {
        int64_t since = b.refs.empty() ? 0 : b.now() - b.refs.back();
        return since > trfc + 40 && since < trefi - 300 && !b.h.phyupd_req();
      },
      static_cast<uint64_t>(4 * trefi));
}

// ============================================================================
// rollback_read_phase
// ============================================================================
// A read phase outside the eye, with the thresholds and write phase of the
// lane left as they are, is swapped in by an override. The first refresh gap
// after the swap must measure the changed read phase and roll the lane back,
// once with the phase moved late and once early. The alarm is off, so the
// errors start no retrain.
int test_rollback_read_phase(const TestArgs& args) {
  const char* test = "rollback_read_phase";
  Bench       b(args);
  if (!bring_up(b, test)) return b.h.errors();
  b.apb().wr(PK_REG_PHYUPD_TIME, PK_PHYUPD_TIME(1024, 16));
  b.apb().wr(PK_REG_MON_CFG, PK_MON_CFG(10, 0));
  Controller& ctrl      = b.h.ctrl();
  ctrl.config().traffic = true;
  b.h.run(500);

  const int trfc = b.h.timing().trfc, trefi = b.h.timing().trefi;
  const int rl = b.h.timing().rl, gate = b.h.restored_gate();
  Channel&  ch   = b.h.channel();
  int       rolled = 0;
  for (int round = 0; round < 2; ++round) {
    const int lane = static_cast<int>((args.seed + 7 * round) % kRxLanes);
    const int sign = round == 0 ? 1 : -1;
    if (!b.h.check(wait_between_gaps(b), "%s: no clock away from refresh", test)) break;

    // Read phase moved until the channel model's eye is closed at it, and
    // never by a whole number of PI turns, so the AFE code moves as well
    uint32_t old   = b.apb().lane_rd(lane, PK_LN_LIVE_RX);
    int      phase = static_cast<int>(PK_LN_RX_PHASE(old));
    int      upper = static_cast<int>(PK_LN_RX_UPPER(old));
    int      lower = static_cast<int>(PK_LN_RX_LOWER(old));
    int      bad   = phase;
    for (int step = 24; step <= 640; step += 8) {
      if (step % 64 == 0) continue;
      bad = phase + sign * step;
      if (!ch.rx_open(lane, bad, rl, gate, upper, lower)) break;
    }
    if (!b.h.check(!ch.rx_open(lane, bad, rl, gate, upper, lower),
                   "%s: lane %d read eye still open at phase %d", test, lane, bad)) {
      continue;
    }
    uint32_t bad_word = PK_LN_RX(bad, upper, lower);
    uint32_t old_tx   = lane < kTxLanes ? b.apb().lane_rd(lane, PK_LN_LIVE_TX) : 0;

    // Override and swap
    clear_irq(b);
    b.apb().lane_wr(lane, PK_LN_SHADOW_RX, bad_word);
    size_t falls = b.falls.size();
    b.apb().wr(PK_REG_CTRL, PK_CTRL_UPDATE_REQ);
    bool swapped = b.h.run_until(
        [&] {
          return b.falls.size() > falls && b.h.codes().rx_pi[lane] == (bad & 63);
        },
        3000);
    if (!b.h.check(swapped, "%s: lane %d read phase %d not swapped in", test, lane, bad)) continue;
    int64_t  swap = b.now();
    uint32_t live = b.apb().lane_rd(lane, PK_LN_LIVE_RX);
    b.h.check(live == bad_word, "%s: lane %d LIVE_RX 0x%08x after the swap, expected 0x%08x",
              test, lane, live, bad_word);

    // Rolled back inside the first gap after the swap
    bool gap_done = b.h.run_until(
        [&] {
          int64_t ref = b.ref_after(swap);
          return ref >= 0 && b.now() > ref + trfc;
        },
        static_cast<uint64_t>(2 * trefi));
    if (!b.h.check(gap_done, "%s: no refresh gap after the swap at %lld", test,
                   static_cast<long long>(swap))) {
      continue;
    }
    int64_t ref = b.ref_after(swap);
    b.h.run(16);
    int64_t back = -1;
    for (int64_t clock : b.rx_changes[lane]) {
      if (clock > swap) {
        back = clock;
        break;
      }
    }
    b.h.note("%s: lane %d read phase %d to %d swapped in by %lld, gap from %lld, first change "
             "after it at %lld",
             test, lane, phase, bad, static_cast<long long>(swap), static_cast<long long>(ref),
             static_cast<long long>(back));
    b.h.check(back > ref && back <= ref + trfc,
              "%s: read phase of lane %d not rolled back inside the gap %lld to %lld", test, lane,
              static_cast<long long>(ref), static_cast<long long>(ref + trfc));

    live            = b.apb().lane_rd(lane, PK_LN_LIVE_RX);
    uint32_t shadow = b.apb().lane_rd(lane, PK_LN_SHADOW_RX);
    uint32_t prev   = b.apb().lane_rd(lane, PK_LN_PREV_RX);
    b.h.check(live == old && shadow == old && prev == old,
              "%s: lane %d LIVE_RX 0x%08x, SHADOW_RX 0x%08x, PREV_RX 0x%08x after the rollback, "
              "expected 0x%08x",
              test, lane, live, shadow, prev, old);
    if (lane < kTxLanes) {
      uint32_t tx = b.apb().lane_rd(lane, PK_LN_LIVE_TX);
      b.h.check(tx == old_tx, "%s: lane %d LIVE_TX %u, expected %u", test, lane, tx, old_tx);
    }
    uint32_t irq = irq_status(b);
    b.h.check(irq & PK_IRQ_ROLLBACK, "%s: no ROLLBACK interrupt (0x%03x)", test, irq);
    rolled += (live == old && (irq & PK_IRQ_ROLLBACK)) ? 1 : 0;
  }
  b.h.check(rolled == 2, "%s: %d of 2 read-phase overrides rolled back", test, rolled);

  ctrl.config().traffic = false;
  ctrl.drain();
  b.h.finish();
  return b.h.errors();
}

// ============================================================================
// reset_after_swap
// ============================================================================
// A reset clears every register of the slice, so what the tracker does after
// a reset and a restore cannot depend on what came before the reset. The
// slice is reset and restored twice with the same settings and edges, first
// with no swap made since training, then straight after a swap of an upper
// threshold that no refresh gap has verified yet. The first two gaps after
// each restore must be of the same kinds (receive or write, from their first
// tracker burst), and with no swap to verify each first burst meets a probe
// point on some lane rather than every lane at its live settings.
struct Readout {
  std::array<LaneRestore, kRxLanes> lanes{};
  std::array<uint32_t, kRxLanes>    edge_rx{}, edge_thr{}, edge_tx{};
  int                               gate = 0;
};

Readout read_out(Bench& b) {
  Readout r;
  for (int lane = 0; lane < kRxLanes; ++lane) {
    uint32_t live             = b.apb().lane_rd(lane, PK_LN_LIVE_RX);
    r.lanes[lane].read_phase  = static_cast<int>(PK_LN_RX_PHASE(live));
    r.lanes[lane].upper       = static_cast<int>(PK_LN_RX_UPPER(live));
    r.lanes[lane].lower       = static_cast<int>(PK_LN_RX_LOWER(live));
    r.lanes[lane].write_phase = 0;
    r.edge_rx[lane]           = b.apb().lane_rd(lane, PK_LN_EDGE_RX);
    r.edge_thr[lane]          = b.apb().lane_rd(lane, PK_LN_EDGE_THR);
    if (lane < kTxLanes) {
      r.lanes[lane].write_phase =
          static_cast<int>(PK_LN_TX_PHASE(b.apb().lane_rd(lane, PK_LN_LIVE_TX)));
      r.edge_tx[lane] = b.apb().lane_rd(lane, PK_LN_EDGE_TX);
    }
  }
  r.gate = static_cast<int>(PK_LATENCY_GATE(b.apb().rd(PK_REG_LATENCY)));
  return r;
}

AfeCodes live_codes(Bench& b) {
  AfeCodes codes;
  for (int lane = 0; lane < kRxLanes; ++lane) {
    uint32_t rx       = b.apb().lane_rd(lane, PK_LN_LIVE_RX);
    codes.rx_pi[lane] = static_cast<uint8_t>(PK_LN_RX_PHASE(rx) & 63u);
    codes.upper[lane] = static_cast<uint8_t>(PK_LN_RX_UPPER(rx));
    codes.lower[lane] = static_cast<uint8_t>(PK_LN_RX_LOWER(rx));
    if (lane < kTxLanes) {
      codes.tx_pi[lane] =
          static_cast<uint8_t>(PK_LN_TX_PHASE(b.apb().lane_rd(lane, PK_LN_LIVE_TX)) & 63u);
    }
  }
  return codes;
}

int count_probed(const AfeCodes& at, const AfeCodes& live) {
  int probed = 0;
  for (int lane = 0; lane < kRxLanes; ++lane) probed += at.rx_equal(live, lane) ? 0 : 1;
  for (int lane = 0; lane < kTxLanes; ++lane) probed += at.tx_equal(live, lane) ? 0 : 1;
  return probed;
}

// Reset, restore, and the opcode of the first tracker burst of each of the
// first two gaps (0 where a gap had none)
std::array<int, 2> restore_and_watch(Bench& b, const Readout& r, const char* test,
                                     const char* when) {
  std::array<int, 2> kinds{};
  Controller&        ctrl = b.h.ctrl();
  b.h.reset();
  b.h.program_timing();
  b.apb().wr(PK_REG_IRQ_ENABLE, kIrqAll);
  b.apb().wr(PK_REG_PHYUPD_TIME, PK_PHYUPD_TIME(1024, 16));
  for (int lane = 0; lane < kRxLanes; ++lane) {
    b.apb().lane_wr(lane, PK_LN_EDGE_RX, r.edge_rx[lane]);
    b.apb().lane_wr(lane, PK_LN_EDGE_THR, r.edge_thr[lane]);
    if (lane < kTxLanes) b.apb().lane_wr(lane, PK_LN_EDGE_TX, r.edge_tx[lane]);
  }
  b.h.restore(r.lanes, r.gate);
  b.h.check(b.apb().rd(PK_REG_TRACK) & 1u, "%s: TRACK.ENABLE clear after the restore %s", test,
            when);
  ctrl.config().traffic = true;

  const int trfc = b.h.timing().trfc;
  for (int gap = 0; gap < 2; ++gap) {
    AfeCodes live = live_codes(b);
    size_t   seen = b.refs.size();
    if (!b.h.check(b.h.run_until([&] { return b.refs.size() > seen; }, 4000),
                   "%s: no controller REF within 4000 clocks %s", test, when)) {
      break;
    }
    int64_t  ref   = b.refs.back();
    int64_t  burst = -1;
    AfeCodes at;
    b.h.run_until(
        [&] {
          Vpk_slice& top = b.h.dut();
          if (top.dram_cmd_valid && (top.dram_cmd_op == kOpRdtr || top.dram_cmd_op == kOpWrtr)) {
            burst       = b.now();
            kinds[gap]  = top.dram_cmd_op;
            at          = b.h.codes();
            return true;
          }
          return false;
        },
        static_cast<uint64_t>(trfc));
    if (!b.h.check(burst >= 0, "%s: no tracker burst in the gap of the REF at %lld %s", test,
                   static_cast<long long>(ref), when)) {
      continue;
    }
    int probed = count_probed(at, live);
    b.h.note("%s: gap %d %s from %lld, first tracker burst %s at %lld with %d settings off live",
             test, gap, when, static_cast<long long>(ref), kinds[gap] == kOpRdtr ? "RDTR" : "WRTR",
             static_cast<long long>(burst), probed);
    b.h.check(probed > 0,
              "%s: first tracker burst of the gap of the REF at %lld %s met every lane at its "
              "live settings, as a verify would",
              test, static_cast<long long>(ref), when);
    b.h.run_until([&] { return b.now() > ref + trfc; }, static_cast<uint64_t>(trfc) + 4);
  }
  ctrl.config().traffic = false;
  ctrl.drain();
  return kinds;
}

int test_reset_after_swap(const TestArgs& args) {
  const char* test = "reset_after_swap";
  Bench       b(args);
  if (!bring_up(b, test)) return b.h.errors();

  // No tracking request can rise this soon after training, so no swap is
  // pending at the first reset.
  Readout            r     = read_out(b);
  std::array<int, 2> plain = restore_and_watch(b, r, test, "after a reset with no swap");

  // Swap of an upper threshold one code up, then a reset before the next REF
  Controller& ctrl      = b.h.ctrl();
  ctrl.config().traffic = true;
  b.h.run(500);
  ctrl.config().traffic = false;
  ctrl.drain();
  const int lane = static_cast<int>(args.seed % kRxLanes);
  if (!b.h.check(wait_between_gaps(b), "%s: no clock away from refresh", test)) {
    return b.h.errors();
  }
  uint32_t old   = b.apb().lane_rd(lane, PK_LN_LIVE_RX);
  int      upper = static_cast<int>(PK_LN_RX_UPPER(old)) + 1;
  size_t   falls = b.falls.size();
  size_t   refs  = b.refs.size();
  b.apb().lane_wr(lane, PK_LN_SHADOW_RX,
                  PK_LN_RX(PK_LN_RX_PHASE(old), upper, PK_LN_RX_LOWER(old)));
  b.apb().wr(PK_REG_CTRL, PK_CTRL_UPDATE_REQ);
  bool swapped = b.h.run_until(
      [&] { return b.falls.size() > falls && b.h.codes().upper[lane] == upper; }, 3000);
  if (!b.h.check(swapped, "%s: lane %d upper threshold %d not swapped in", test, lane, upper)) {
    return b.h.errors();
  }
  if (!b.h.check(b.refs.size() == refs, "%s: a REF came between the override and the swap",
                 test)) {
    return b.h.errors();
  }
  b.h.note("%s: lane %d upper threshold %d swapped in at %lld, reset follows", test, lane, upper,
           static_cast<long long>(b.now()));
  std::array<int, 2> after = restore_and_watch(b, r, test, "after a reset with a swap unverified");

  for (int gap = 0; gap < 2; ++gap) {
    b.h.check(after[gap] == plain[gap],
              "%s: gap %d after the second restore opens with opcode %d, after the first with %d",
              test, gap, after[gap], plain[gap]);
  }
  b.h.finish();
  return b.h.errors();
}

// ============================================================================
// tracker_fifo
// ============================================================================
// Tracking under traffic, in which every RDTR of the tracker in FIFO mode
// must pop an entry that the tracker wrote. The DRAM model counts the pops
// that find the training FIFO empty.
int test_tracker_fifo(const TestArgs& args) {
  const char* test = "tracker_fifo";
  Bench       b(args);
  if (!bring_up(b, test)) return b.h.errors();
  Controller& ctrl      = b.h.ctrl();
  ctrl.config().traffic = true;

  const uint64_t empty_before = b.h.dram().fifo_empty_pops();
  const int64_t  start        = b.now();
  const int64_t  clocks       = 60000;
  b.h.run(static_cast<uint64_t>(clocks));
  const uint64_t empty = b.h.dram().fifo_empty_pops() - empty_before;
  const int      wrtr  = b.h.dram().count_commands(kOpWrtr, start, b.now());
  const int      rdtr  = b.h.dram().count_commands(kOpRdtr, start, b.now());

  b.h.note("%s: %lld clocks of tracking, %d WRTR, %d RDTR, %llu RDTR on an empty FIFO", test,
           static_cast<long long>(clocks), wrtr, rdtr, static_cast<unsigned long long>(empty));
  b.h.check(wrtr > 0, "%s: the tracker wrote no training burst in %lld clocks", test,
            static_cast<long long>(clocks));
  b.h.check(empty == 0, "%s: %llu RDTR found the training FIFO empty, expected none", test,
            static_cast<unsigned long long>(empty));
  uint32_t proto = b.apb().rd(PK_REG_PROTO);
  b.h.check(proto == 0, "%s: PROTO 0x%x", test, proto);
  b.h.finish();
  return b.h.errors();
}

}  // namespace

const std::vector<TestInfo>& mut_tests() {
  static const std::vector<TestInfo> list = {
      {"rollback_read_phase", test_rollback_read_phase, false},
      {"reset_after_swap", test_reset_after_swap, false},
      {"tracker_fifo", test_tracker_fifo, false},
  };
  return list;
}

}  // namespace pk

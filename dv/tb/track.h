// ============================================================================
// track.h : drift tracking bench and its checks
// ============================================================================
#ifndef PK_TB_TRACK_H
#define PK_TB_TRACK_H

#include <cstdint>
#include <functional>
#include <random>
#include <vector>

#include "Vpk_slice.h"
#include "ctrl.h"
#include "harness.h"
#include "pk_regs.h"
#include "tests.h"

namespace pk {
namespace trk {

constexpr uint32_t kAllRx       = (1u << kRxLanes) - 1;
constexpr uint32_t kAllTx       = (1u << kTxLanes) - 1;
constexpr uint32_t kIrqAll      = 0x7FFu;
constexpr double   kTrackLimit  = 3.0;  // steps and codes from the centre
constexpr uint64_t kTrainLimit  = 400000;
constexpr int64_t  kSampleEvery = 1000;
constexpr int      kReportLimit = 8;  // violations printed one by one

enum Kind { kRead = kReadPhase, kWrite = kWritePhase, kUpper = kUpperCode, kLower = kLowerCode,
            kKinds = kSettingKinds };
inline const char* const kKindName[kKinds] = {"read phase", "write phase", "upper threshold",
                                              "lower threshold"};

// ============================================================================
// Bench
// ============================================================================
// Largest distance of a live setting from the analytic centre, per kind
struct Figures {
  double   worst[kKinds]       = {};
  int      worst_lane[kKinds]  = {};
  int64_t  worst_clock[kKinds] = {};
  uint64_t over[kKinds]        = {};
  uint64_t samples             = 0;
  int      reported            = 0;

  uint64_t over_total() const { return over[0] + over[1] + over[2] + over[3]; }
};

// Counts at the start of a tracking run, for the run's own figures
struct Counts {
  uint64_t reads = 0, writes = 0, checked = 0, unchecked = 0, dram_writes = 0;
  uint64_t requests = 0, swaps = 0, withdrawn = 0, owned = 0, busy = 0;
};

struct Bench {
  explicit Bench(const TestArgs& args) : h(config(args)), rng(args.seed * 6151 + 29) {
    h.add_monitor([this] { step(); });
    auto forward       = h.dram().on_write;
    h.dram().on_write  = [this, forward](const DramWriteRecord& record) {
      if (record.op == kOpWr) ++dram_writes;
      if (forward) forward(record);
    };
  }

  static HarnessConfig config(const TestArgs& args) {
    HarnessConfig config = HarnessConfig::seeded(args.seed);
    config.watchdog      = 1000000;
    return config;
  }

  // Controller REF and first commands after it, taken from the DFI inputs
  void step() {
    Vpk_slice& top = h.dut();
    if (h.in_reset() || !top.dfi_cmd_valid) return;
    int64_t clock = static_cast<int64_t>(h.now());
    if (top.dfi_cmd_op == kOpRef) {
      refs.push_back(clock);
      first_after_ref.push_back(-1);
      first_op.push_back(0);
    } else if ((top.dfi_cmd_op == kOpRd || top.dfi_cmd_op == kOpWr) && !refs.empty() &&
               first_after_ref.back() < 0) {
      first_after_ref.back() = clock;
      first_op.back()        = top.dfi_cmd_op;
    }
  }

  Counts counts() {
    Counts c;
    Controller& ctrl = h.ctrl();
    c.reads          = ctrl.reads();
    c.writes         = ctrl.writes();
    c.checked        = ctrl.reads_checked();
    c.unchecked      = ctrl.reads_unchecked();
    c.dram_writes    = dram_writes;
    c.requests       = h.update_requests();
    c.swaps          = h.update_swaps();
    c.withdrawn      = h.update_timeouts();
    c.owned          = ctrl.owned_clocks();
    c.busy           = ctrl.busy_clocks();
    return c;
  }

  int64_t now() const { return static_cast<int64_t>(h.now()); }

  Harness              h;
  std::mt19937_64      rng;
  uint64_t             dram_writes = 0;
  std::vector<int64_t> refs;             // DFI clocks of controller REF
  std::vector<int64_t> first_after_ref;  // first RD or WR after each
  std::vector<int>     first_op;
};

inline Channel& channel(Bench& b) { return b.h.channel(); }
inline Apb&     apb(Bench& b) { return b.h.apb(); }

// ============================================================================
// Training and latencies
// ============================================================================
struct LatencySet {
  int cmd_delay;
  int rl;
  int wl;
  int wcrcl;
};

constexpr LatencySet kDefault = {4, 8, 2, 4};

void set_latencies(Bench& b, const LatencySet& set);
bool train(Bench& b, const char* test, uint64_t* clocks = nullptr);
bool bring_up(Bench& b, const LatencySet& set, const char* test, uint64_t* clocks = nullptr);
void check_trained(Bench& b, const char* test);

// ============================================================================
// Drift and tracking error
// ============================================================================
void plan_drift(Bench& b, int64_t clocks, uint32_t keep_rx = 0, uint32_t keep_tx = 0);

struct Judge {
  uint32_t rx_lanes = kAllRx;  // lanes held to the limit
  uint32_t tx_lanes = kAllTx;
  // Threshold lanes checked only while their centre lies within the DAC range
  uint32_t in_range_upper = 0;
  uint32_t in_range_lower = 0;
};

void record(Bench& b, Figures& f, int kind, int lane, int value, double centre, bool judged,
            const char* test);
void sample(Bench& b, Figures& f, const Judge& judge, const char* test);
void track(Bench& b, int64_t clocks, const Judge& judge, Figures& f, const char* test,
           const std::function<void()>& after_sample = nullptr);
void end_traffic(Bench& b);
void report(Bench& b, const Figures& f, const Counts& before, const char* test);
void check_quiet_irq(Bench& b, const char* test);
void drift_and_judge(Bench& b, int64_t clocks, const char* test);

}  // namespace trk
}  // namespace pk

#endif

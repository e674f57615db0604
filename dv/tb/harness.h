// ============================================================================
// harness.h : Verilated slice in its clock loop with models
// ============================================================================
#ifndef PK_TB_HARNESS_H
#define PK_TB_HARNESS_H

#include <array>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <stdexcept>
#include <string>
#include <vector>

#include "apb.h"
#include "channel.h"
#include "code.h"
#include "dram.h"

class VerilatedContext;
class VerilatedFstC;
class Vpk_slice;

namespace pk {

class Controller;

// Thrown to end a test early: error limit, watchdog or assertion
struct TestAbort : std::runtime_error {
  explicit TestAbort(const std::string& what) : std::runtime_error(what) {}
};

// AFE control outputs of one clock
struct AfeCodes {
  std::array<uint8_t, kRxLanes> rx_pi{};
  std::array<uint8_t, kRxLanes> upper{};
  std::array<uint8_t, kRxLanes> lower{};
  std::array<uint8_t, kTxLanes> tx_pi{};
  uint32_t                      term = 0;

  bool rx_equal(const AfeCodes& other, int lane) const {
    return rx_pi[lane] == other.rx_pi[lane] && upper[lane] == other.upper[lane] &&
           lower[lane] == other.lower[lane];
  }
  bool tx_equal(const AfeCodes& other, int lane) const { return tx_pi[lane] == other.tx_pi[lane]; }
  bool operator==(const AfeCodes& other) const {
    return rx_pi == other.rx_pi && upper == other.upper && lower == other.lower &&
           tx_pi == other.tx_pi && term == other.term;
  }
};

// Slice configuration the testbench programs and its models follow
struct SliceTiming {
  int cmd_delay = 4;
  int rl        = 8;
  int wl        = 2;
  int wcrcl     = 4;
  int settle    = 4;
  int trefi     = 1024;
  int trfc      = 160;

  // Controller commands pass the DFI input register before the delay line
  int dfi_to_dram() const { return cmd_delay + 1; }
  int wrlat() const { return cmd_delay + wl - 5; }
};

// One lane's restore values
struct LaneRestore {
  int read_phase  = 2560;
  int upper       = 88;
  int lower       = 40;
  int write_phase = 512;
};

// Trained accuracy target, in PI steps and threshold codes
constexpr double kTargetSteps = 2.0;
constexpr double kTargetCodes = 2.0;

// Live settings, the channel model's centres and their difference. The
// largest distance of each kind is taken over the lanes asked for. The write
// phase of an EDC lane stays zero.
enum SettingKind { kReadPhase, kWritePhase, kUpperCode, kLowerCode, kSettingKinds };

struct TrainedError {
  std::array<std::array<int, kSettingKinds>, kRxLanes>    live{};
  std::array<std::array<double, kSettingKinds>, kRxLanes> centre{};
  std::array<std::array<double, kSettingKinds>, kRxLanes> lane{};  // live minus centre
  std::array<double, kSettingKinds>                       worst{};
  std::array<int, kSettingKinds>                          worst_lane{{-1, -1, -1, -1}};
};

// Received symbol pairs replaced in one burst, (lane, pair) -> two symbols
struct PairPlan {
  std::map<std::pair<int, int>, std::pair<uint8_t, uint8_t>> pairs;

  void apply(std::array<Symbols, kRxLanes>& rx) const {
    for (const auto& entry : pairs) {
      rx[entry.first.first][2 * entry.first.second]     = entry.second.first;
      rx[entry.first.first][2 * entry.first.second + 1] = entry.second.second;
    }
  }
};

struct HarnessConfig {
  uint64_t      seed = 1;
  ChannelConfig channel;
  DramConfig    dram;
  uint64_t      watchdog    = 2000000;  // clocks before a hung test fails
  int           error_limit = 20;

  // Harness and channel model from one seed
  static HarnessConfig seeded(uint64_t seed) {
    HarnessConfig config;
    config.seed         = seed;
    config.channel.seed = seed;
    return config;
  }
};

class Harness {
 public:
  explicit Harness(const HarnessConfig& config);
  ~Harness();

  Harness(const Harness&)            = delete;
  Harness& operator=(const Harness&) = delete;

  // --------------------------------------------------------------------------
  // Clock loop
  // --------------------------------------------------------------------------
  void     tick();
  void     run(uint64_t clocks);
  bool     run_until(const std::function<bool()>& done, uint64_t limit);
  void     reset(int clocks = 4);
  void     set_reset(bool asserted);
  uint64_t now() const { return clock_; }
  bool     in_reset() const { return reset_asserted_ || clock_ < released_ + 2; }
  uint64_t out_of_reset() const { return released_ + 2; }  // first clock out of reset
  void     set_watchdog(uint64_t clocks) { watchdog_ = clock_ + clocks; }

  // Hooks run in every clock before its rising edge, after the inputs are set
  void add_monitor(const std::function<void()>& hook) { monitors_.push_back(hook); }

  // --------------------------------------------------------------------------
  // Models and drivers
  // --------------------------------------------------------------------------
  Vpk_slice&           dut() { return *top_; }
  Channel&             channel() { return *channel_; }
  Dram&                dram() { return *dram_; }
  Apb&                 apb() { return apb_; }
  Controller&          ctrl() { return *ctrl_; }
  const HarnessConfig& config() const { return config_; }

  // Replace the channel with one of a new configuration (before the reset)
  void rebuild_models(const ChannelConfig& channel, const DramConfig& dram);

  // --------------------------------------------------------------------------
  // Observed ports of the current clock
  // --------------------------------------------------------------------------
  const AfeCodes&                      codes() const { return codes_; }
  const std::array<Symbols, kTxLanes>& tx_symbols() const { return tx_syms_; }
  bool                                 tx_en() const { return tx_en_; }
  bool                                 init_complete() const;
  bool                                 phyupd_req() const;
  int                                  phyupd_type() const;
  bool                                 irq() const;
  bool                                 rddata_valid() const;
  bool                                 rddata_err() const;
  Burst                                rddata() const;

  // Optional override of afe_rx_sym for one clock's samples (pin interval)
  std::function<void(int64_t interval, std::array<Symbols, kRxLanes>&)> rx_filter;

  // The slice's samples of the planned pairs in the burst that starts at
  // DRAM unit interval dram_ui, replaced through the channel
  void inject_pairs(int64_t dram_ui, const PairPlan& plan);

  // --------------------------------------------------------------------------
  // Slice set-up
  // --------------------------------------------------------------------------
  SliceTiming&                      timing() { return timing_; }
  void                              program_timing();  // TIMING and REFRESH from timing()
  std::array<LaneRestore, kRxLanes> analytic_restore(int gate);
  int                               default_gate() const { return timing_.rl + 5; }
  void restore(const std::array<LaneRestore, kRxLanes>& lanes, int gate, uint64_t limit = 20000);
  void restore_analytic(int gate = -1);  // restore at the channel's centres
  void disable_tracking();
  void read_latency();  // LATENCY into the controller

  // TRAIN_START, then clocks until dfi_init_complete and LATENCY read. A
  // training not complete within limit clocks fails the test. The optional
  // step runs right after TRAIN_START, ahead of the limit.
  bool train(const char* test, uint64_t watchdog, uint64_t limit, uint64_t* clocks = nullptr,
             const std::function<void()>& started = nullptr);

  int                                      restored_gate() const { return gate_; }
  const std::array<LaneRestore, kRxLanes>& restored() const { return restored_; }

  // --------------------------------------------------------------------------
  // Eye state at the settings of a clock
  // --------------------------------------------------------------------------
  bool            rx_open(int lane, const AfeCodes& codes);
  bool            tx_open(int lane, const AfeCodes& codes);
  void            set_eye_mask(uint32_t lanes) { eye_mask_ = lanes; }  // dead lanes left out
  uint32_t        eye_mask() const { return eye_mask_; }
  bool            all_rx_open(const AfeCodes& codes);
  bool            all_tx_open(const AfeCodes& codes);
  const AfeCodes* codes_at(int64_t clock) const;

  // --------------------------------------------------------------------------
  // Checks
  // --------------------------------------------------------------------------
  void fail(const char* format, ...) __attribute__((format(printf, 2, 3)));
  void note(const char* format, ...) __attribute__((format(printf, 2, 3)));
  bool check(bool condition, const char* format, ...) __attribute__((format(printf, 3, 4)));
  int  errors() const { return errors_; }

  // In-flight and update invariants
  uint64_t invariant_bursts() const { return invariant_bursts_; }
  uint64_t update_requests() const { return update_requests_; }
  uint64_t update_grants() const { return update_grants_; }  // granted tracking windows
  uint64_t update_swaps() const { return update_swaps_; }    // those that changed the codes
  uint64_t update_timeouts() const { return update_timeouts_; }

  // Expected AFE codes of some lanes after the next granted tracking window
  void expect_swap(const AfeCodes& codes, uint32_t rx_lanes = (1u << kRxLanes) - 1,
                   uint32_t tx_lanes = (1u << kTxLanes) - 1) {
    expected_swap_     = codes;
    expect_swap_valid_ = true;
    swap_rx_lanes_     = rx_lanes;
    swap_tx_lanes_     = tx_lanes;
  }
  bool swap_expected() const { return expect_swap_valid_; }

  // AFE codes on both sides of the last swap
  const AfeCodes& before_swap() const { return before_swap_; }
  const AfeCodes& after_swap() const { return after_swap_; }

  // Live settings against the channel model's centres, in steps and codes
  TrainedError trained_error(uint32_t lanes);

  // The same, with every lane of `lanes` held to `steps` on both phases and
  // `codes` on both thresholds. Each lane goes to after_lane once it has been
  // read and checked, so a caller can read more of the lane in the same order.
  using LaneStep = std::function<void(int lane, const TrainedError& error)>;
  TrainedError check_trained(const char* test, uint32_t lanes, double steps = kTargetSteps,
                             double codes = kTargetCodes, const LaneStep& after_lane = nullptr);

  void finish();  // end-of-test checks

 private:
  struct Flight {
    int64_t  start;  // first clock in which no code may change
    int64_t  end;    // last such clock
    int64_t  settle_from;
    int64_t  settle_to;
    uint32_t rx_lanes;
    uint32_t tx_lanes;
    int      op;
    int64_t  clock;
  };

  struct UpdateTrack {
    bool     active  = false;
    bool     granted = false;
    int      type    = 0;
    int64_t  rise    = 0;
    int64_t  grant   = 0;
    AfeCodes at_rise;
    int      change_clocks = 0;
    bool     refresh_seen  = false;
  };

  void sample_outputs();
  void dump();
  void drive_inputs();
  void check_flights();
  void add_flights(int op, int64_t clock);
  void check_update();
  void check_dram_errors();
  void record_codes();
  void lane_error(int lane, uint32_t lanes, TrainedError& result);

  HarnessConfig                      config_;
  std::unique_ptr<VerilatedContext>  context_;
  std::unique_ptr<Vpk_slice>         top_;
  VerilatedFstC*                     trace_ = nullptr;
  std::unique_ptr<Channel>           channel_;
  std::unique_ptr<Dram>              dram_;
  std::unique_ptr<Controller>        ctrl_;
  Apb                                apb_;
  std::vector<std::function<void()>> monitors_;

  uint64_t clock_          = 0;
  uint64_t watchdog_       = 0;
  bool     reset_asserted_ = false;
  uint64_t released_       = 0;
  int      errors_         = 0;

  SliceTiming                       timing_;
  int                               gate_ = 13;
  std::array<LaneRestore, kRxLanes> restored_{};

  AfeCodes                      codes_;
  std::deque<AfeCodes>          code_history_;  // newest last
  std::array<Symbols, kTxLanes> tx_syms_{};
  bool                          tx_en_ = false;
  std::array<Symbols, kRxLanes> rx_next_{};
  std::array<Symbols, kRxLanes> rx_drive_{};
  size_t                        dram_errors_seen_ = 0;

  std::deque<Flight> flights_;
  uint64_t           invariant_bursts_ = 0;
  UpdateTrack        update_;
  uint64_t           update_requests_ = 0;
  uint64_t           update_grants_   = 0;
  uint64_t           update_swaps_    = 0;
  uint64_t           update_timeouts_ = 0;
  AfeCodes           expected_swap_;
  bool               expect_swap_valid_ = false;
  uint32_t           swap_rx_lanes_     = 0;
  AfeCodes           before_swap_;
  AfeCodes           after_swap_;
  uint32_t           swap_tx_lanes_ = 0;
  int64_t            last_refresh_  = -1000000;
  uint32_t           eye_mask_      = 0;
};

}  // namespace pk

#endif

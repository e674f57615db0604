// ============================================================================
// channel.h : PAM3 lane channel model, both directions
// ============================================================================
// Every clock x, after the DUT outputs of clock x are known: tx_clock() takes
// afe_tx_sym, afe_tx_en and afe_tx_pi, the DRAM model then drives and samples
// through drive() and dram_sample(), and rx_clock() returns the samples of
// pin interval x, which go on afe_rx_sym in clock x+1. Times are in UI from
// the start of clock 0 at the DRAM pins. Eye queries give the analytic centre
// at ChannelConfig::contour and the open check at ChannelConfig::open_contour.
#pragma once

#include <cstdint>
#include <map>
#include <utility>
#include <vector>

#include "code.h"

namespace pk {

// ----------------------------------------------------------------------------
// Configuration
// ----------------------------------------------------------------------------
struct ChannelConfig {
  uint64_t seed         = 1;
  double   skew_ui      = 4.0;    // per-lane skew, uniform in +-skew_ui
  double   offset_codes = 20.0;   // per-slicer offset, uniform in +-offset_codes
  double   level_lsb    = 48.0;   // nominal level spacing
  double   precursor    = 0.05;   // ISI, fraction of the next symbol
  double   postcursor   = 0.05;   // ISI, fraction of the previous symbol
  double   edge_ui      = 0.6;    // linear transition time
  double   noise_lsb    = 1.4;    // Gaussian sigma at the slicers
  double   contour      = 1e-3;   // error probability of the published eye
  double   open_contour = 1e-12;  // error probability of the open check
  int      settle_clocks = 4;
  bool     drift        = false;
  int64_t  timing_drift_clocks    = 10000;  // one PI step
  int64_t  threshold_drift_clocks = 20000;  // one DAC code
  bool     float_unterminated     = true;   // undriven, unterminated lane

  static ChannelConfig moderate() { return ChannelConfig(); }
  static ChannelConfig ideal();
};

// Eye of one lane. Times are the sample instant less the start of the DRAM
// symbol, skew included. Threshold edges and centres are DAC codes.
struct LaneEye {
  bool   open          = false;
  double left_ui       = 0.0;
  double right_ui      = 0.0;
  double centre_ui     = 0.0;
  double upper_low     = 0.0;
  double upper_high    = 0.0;
  double upper_centre  = 0.0;
  double lower_low     = 0.0;
  double lower_high    = 0.0;
  double lower_centre  = 0.0;
  double width_ui() const { return right_ui - left_ui; }
};

enum class DriftKind { RxTiming, TxTiming, Upper, Lower };

// ----------------------------------------------------------------------------
// Channel
// ----------------------------------------------------------------------------
class Channel {
 public:
  explicit Channel(const ChannelConfig& config = ChannelConfig());

  const ChannelConfig& config() const { return config_; }

  // Lane setup, drawn from the seed at construction
  void set_rx_skew(int lane, double ui);
  void set_tx_skew(int lane, double ui);
  void set_offsets(int lane, double upper, double lower);
  void set_rx_amplitude(int lane, double scale);
  void set_tx_amplitude(int lane, double scale);
  void set_closed(int lane, bool closed);
  void set_noise(double lsb);
  void set_settle(int clocks);
  void set_drift(bool enable);
  void set_drift_direction(DriftKind kind, int lane, int direction);
  void reverse_drift_at(DriftKind kind, int lane, int64_t clock);

  double rx_skew(int lane) const { return rx_[lane].skew; }
  double tx_skew(int lane) const { return tx_[lane].skew; }
  double upper_offset(int lane) const { return rx_[lane].offset_upper; }
  double lower_offset(int lane) const { return rx_[lane].offset_lower; }
  int drift_direction(DriftKind kind, int lane) const;

  // Per clock
  void tx_clock(int64_t clock, const Symbols* tx_sym, bool tx_en,
                const uint8_t* tx_pi);
  void rx_clock(int64_t clock, const uint8_t* rx_pi, const uint8_t* thr_upper,
                const uint8_t* thr_lower, uint32_t term_en, Symbols* rx_sym);

  // DRAM side: drive its UI [ui, ui+1) on an RX lane, or sample a TX lane at
  // ui + 0.5 with the nominal thresholds
  void drive(int lane, int64_t ui, int level);
  void drive_symbols(int lane, int64_t first_ui, const Symbols& symbols);
  bool driven(int lane, int64_t ui) const;
  bool driven_any(int lane, int64_t first_ui, int count) const;
  int dram_sample(int lane, int64_t ui);

  // Whole bursts: drive returns true where a UI was already driven and then
  // keeps the old symbol if keep_driven; sampling fills 40 levels from ui
  bool drive_burst(int lane, int64_t first_ui, const Symbols& symbols,
                   bool keep_driven);
  void dram_sample_burst(int lane, int64_t first_ui, int* levels);

  // Injection: sample n of an RX lane reads code, or the DRAM's sample of a
  // TX lane in UI ui reads level
  void inject_rx(int lane, int64_t sample, uint8_t code);
  void inject_tx(int lane, int64_t ui, int level);

  // Pair errors: while the gate is open, a share `rate` (0 to 1) of the
  // pairs of every burst driven on the lane is replaced by the two symbols
  // given, spread evenly over the bursts. The harness opens the gate while
  // dfi_init_complete is high and no retrain or eye-scan request is up. The
  // pairs replaced in each burst are kept for 4,096 clocks, by burst start.
  void set_pair_errors(int lane, double rate, uint8_t first, uint8_t second);
  void set_error_gate(bool open) { error_gate_ = open; }
  uint32_t replaced_pairs(int lane, int64_t first_ui) const;
  uint64_t pairs_replaced(int lane) const { return rx_.at(lane).errors.replaced; }

  // First RX sample n (n + pi/64 at or after arrival) of DRAM UI dram_ui
  int64_t rx_sample_of(int lane, int64_t dram_ui, int pi) const;
  static int64_t write_sample_ui(int64_t clock, int wl, int symbol) {
    return 40 * (clock + wl) + 8 + symbol;
  }

  // Analytic eyes, recomputed after drift or a lane change
  const LaneEye& rx_eye(int lane);
  const LaneEye& tx_eye(int lane);
  double rx_centre_pi(int lane);
  double read_phase_centre(int lane, int rl, int gate);
  double write_phase_centre(int lane);
  double upper_centre(int lane) { return rx_eye(lane).upper_centre; }
  double lower_centre(int lane) { return rx_eye(lane).lower_centre; }
  static double read_phase_formula(int rl, int gate, double skew_ui);
  static double write_phase_formula(double skew_ui);

  // Data integrity: symbols at these settings err with less than the
  // open-check probability
  bool rx_open(int lane, int read_phase, int rl, int gate, int thr_upper,
               int thr_lower);
  bool rx_open_at(int lane, double ui, int thr_upper, int thr_lower);

  // Share of symbols whose upper or lower slicer bit is wrong at sample
  // instant ui of the intended symbol, over uniform random neighbours. An
  // instant outside the symbol samples a neighbour.
  double rx_bit_error_rate(int lane, double ui, int thr_upper, int thr_lower,
                           bool lower_slicer);
  bool tx_open(int lane, int write_phase);
  bool tx_open_at(int lane, double ui);
  bool rx_settled(int lane, int64_t clock) const {
    return clock >= rx_[lane].garble_until;
  }
  bool tx_settled(int lane, int64_t clock) const {
    return clock >= tx_[lane].garble_until;
  }

  // Changes counted by the model, for tests
  uint64_t rx_changes(int lane) const { return rx_[lane].changes; }
  uint64_t tx_changes(int lane) const { return tx_[lane].changes; }
  uint64_t tx_bubbles() const { return tx_bubbles_; }
  uint64_t drift_steps() const { return drift_steps_; }

  // Gaussian of unit sigma from the model's generator
  double gaussian();
  uint64_t random();

 private:
  static constexpr int kRing = 2048;  // UI per lane kept for both directions
  static constexpr int64_t kNever = -(int64_t(1) << 62);
  static constexpr uint8_t kNoisy = 4;
  static constexpr int kTxWords = 64;

  struct Extremes {
    double high[3];  // highest noise-free value for a_k = -1, 0, +1
    double low[3];
  };

  struct PairErrors {
    double   rate = 0.0;
    double   credit = 0.0;
    uint8_t  first = 0;
    uint8_t  second = 0;
    uint64_t replaced = 0;
    std::map<int64_t, uint32_t> bursts;  // first UI, replaced pairs
  };

  struct RxLane {
    double  skew = 0.0;
    double  offset_upper = 0.0;
    double  offset_lower = 0.0;
    double  amplitude = 1.0;
    bool    closed = false;
    int     drift_timing = 1;
    int     drift_upper = 1;
    int     drift_lower = 1;
    int64_t reverse_timing = -1;
    int64_t reverse_upper = -1;
    int64_t reverse_lower = -1;
    int64_t drift_phase_timing = 0;
    int64_t drift_phase_thr = 0;
    int     pi = -1;
    int     thr_upper = -1;
    int     thr_lower = -1;
    int64_t garble_until = 0;
    uint64_t changes = 0;
    int64_t drive_tag[kRing];
    int8_t  drive_level[kRing];
    int64_t driven_last = kNever;
    bool    eye_valid = false;
    LaneEye eye;
    PairErrors errors;

    // Noise-free value and decision per five-symbol window, kept while the
    // sampling fraction and the thresholds stay put
    double  table_u = -1.0;
    double  table_amplitude = -1.0;
    double  table_upper = 0.0;
    double  table_lower = 0.0;
    double  table_sigma = -1.0;
    bool    decisions_valid = false;
    double  value[243];
    uint8_t decision[243];    // code, or kNoisy where noise can flip it
  };

  // One clock of afe_tx_sym, launched from UI 40(clock + 1)
  struct TxWord {
    int64_t clock = kNever;
    bool    driven = false;
    uint8_t pi = 0;
    int8_t  levels[kSyms] = {};
  };

  struct TxLane {
    double  skew = 0.0;
    double  amplitude = 1.0;
    int     drift_timing = 1;
    int64_t reverse_timing = -1;
    int64_t drift_phase = 0;
    int     pi = -1;
    int64_t garble_until = 0;
    uint64_t changes = 0;
    TxWord  words[kTxWords];
    double  weights[5] = {};
    double  weights_u = -1.0;
    double  weights_amplitude = -1.0;
    bool    eye_valid = false;
    LaneEye eye;
  };

  void weights(double amplitude, double u, double* w) const;
  Extremes extremes(double amplitude, double u) const;
  double slicer_margin(const Extremes& e, double upper, double lower) const;
  double dram_threshold() const;
  void compute_rx_eye(int lane);
  void compute_tx_eye(int lane);
  int tx_level(const TxLane& lane, int64_t ui) const;
  double tx_phase(const TxLane& lane, int64_t ui) const;
  void apply_drift(int64_t clock);
  void prepare_tables(RxLane& lane, double u, double upper, double lower);
  uint8_t slice(double value, double upper, double lower);
  void sample_floating(const int* levels, const double* w, double upper,
                       double lower, Symbols& out);
  void invalidate_eyes();

  ChannelConfig config_;
  uint64_t rng_[4];
  uint64_t gauss_bits_ = 0;
  int gauss_left_ = 0;
  const float* noise_table_ = nullptr;
  double noise_z_cut_ = 0.0;
  double z_contour_ = 0.0;
  double z_open_ = 0.0;
  std::vector<RxLane> rx_;
  std::vector<TxLane> tx_;
  std::multimap<int64_t, std::pair<int, int>> rx_inject_;  // key, lane, value
  std::multimap<int64_t, std::pair<int, int>> tx_inject_;
  bool error_gate_ = false;
  uint64_t tx_bubbles_ = 0;
  uint64_t drift_steps_ = 0;
  int64_t last_drift_clock_ = -1;
};

}  // namespace pk

// ============================================================================
// channel.cpp : PAM3 lane channel model, both directions
// ============================================================================
#include "channel.h"

#include <algorithm>
#include <cmath>
#include <limits>
#include <stdexcept>

namespace pk {

namespace {

constexpr int8_t kFloating = 3;
constexpr int64_t kNoTag = std::numeric_limits<int64_t>::min();

// ----------------------------------------------------------------------------
// Random numbers
// ----------------------------------------------------------------------------
uint64_t splitmix(uint64_t& state) {
  uint64_t z = (state += 0x9E3779B97F4A7C15ull);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

inline uint64_t rotl(uint64_t x, int k) { return (x << k) | (x >> (64 - k)); }

// Inverse normal CDF, rational approximation good to about 1e-9
double normal_quantile(double p) {
  static const double a[] = {-3.969683028665376e+01, 2.209460984245205e+02,
                             -2.759285104469687e+02, 1.383577518672690e+02,
                             -3.066479806614716e+01, 2.506628277459239e+00};
  static const double b[] = {-5.447609879822406e+01, 1.615858368580409e+02,
                             -1.556989798598866e+02, 6.680131188771972e+01,
                             -1.328068155288572e+01};
  static const double c[] = {-7.784894002430293e-03, -3.223964580411365e-01,
                             -2.400758277161838e+00, -2.549732539343734e+00,
                             4.374664141464968e+00,  2.938163982698783e+00};
  static const double d[] = {7.784695709041462e-03, 3.224671290700398e-01,
                             2.445134137142996e+00, 3.754408661907416e+00};
  double x;
  if (p < 0.02425) {
    double q = std::sqrt(-2 * std::log(p));
    x = (((((c[0] * q + c[1]) * q + c[2]) * q + c[3]) * q + c[4]) * q + c[5]) /
        ((((d[0] * q + d[1]) * q + d[2]) * q + d[3]) * q + 1);
  } else if (p > 1 - 0.02425) {
    double q = std::sqrt(-2 * std::log(1 - p));
    x = -(((((c[0] * q + c[1]) * q + c[2]) * q + c[3]) * q + c[4]) * q + c[5]) /
        ((((d[0] * q + d[1]) * q + d[2]) * q + d[3]) * q + 1);
  } else {
    double q = p - 0.5;
    double r = q * q;
    x = (((((a[0] * r + a[1]) * r + a[2]) * r + a[3]) * r + a[4]) * r + a[5]) *
        q /
        (((((b[0] * r + b[1]) * r + b[2]) * r + b[3]) * r + b[4]) * r + 1);
  }
  // One Newton step on the exact CDF
  double error = 0.5 * std::erfc(-x / std::sqrt(2.0)) - p;
  double density = std::exp(-0.5 * x * x) / std::sqrt(2 * M_PI);
  return x - error / density;
}

// Noise is read from a table of 65536 quantiles, four draws to a 64-bit word.
// The tails stop near 4.3 sigma, far beyond every contour the tests use.
struct NormalTable {
  float value[65536];
  NormalTable() {
    for (int i = 0; i < 65536; ++i)
      value[i] = float(normal_quantile((i + 0.5) / 65536.0));
  }
};

const NormalTable& normal_table() {
  static const NormalTable table;
  return table;
}

inline int64_t floor_div(double value) {
  int64_t whole = int64_t(value);
  return double(whole) > value ? whole - 1 : whole;
}

constexpr double kBelowOne = 0x1.fffffffffffffp-1;

}  // namespace

// ----------------------------------------------------------------------------
// Configuration
// ----------------------------------------------------------------------------
ChannelConfig ChannelConfig::ideal() {
  ChannelConfig config;
  config.skew_ui = 0.0;
  config.offset_codes = 0.0;
  config.precursor = 0.0;
  config.postcursor = 0.0;
  config.edge_ui = 0.0;
  config.noise_lsb = 0.0;
  return config;
}

// ----------------------------------------------------------------------------
// Construction and lane setup
// ----------------------------------------------------------------------------
Channel::Channel(const ChannelConfig& config)
    : config_(config), rx_(kRxLanes), tx_(kTxLanes) {
  if (config_.edge_ui < 0.0 || config_.edge_ui > 1.0)
    throw std::runtime_error("channel: edge_ui must lie in 0 to 1");
  uint64_t state = config_.seed;
  for (uint64_t& word : rng_) word = splitmix(state);
  noise_table_ = normal_table().value;
  noise_z_cut_ = noise_table_[65535] + 1e-6;
  z_contour_ = normal_quantile(1.0 - config_.contour);
  z_open_ = normal_quantile(1.0 - config_.open_contour);

  auto uniform = [&](double span) {
    return span * (2.0 * double(random() >> 11) / 9007199254740992.0 - 1.0);
  };
  auto direction = [&]() { return (random() & 1) ? 1 : -1; };
  auto phase = [&](int64_t period) {
    return period > 0 ? int64_t(random() % uint64_t(period)) : 0;
  };

  for (RxLane& lane : rx_) {
    lane.skew = uniform(config_.skew_ui);
    lane.offset_upper = uniform(config_.offset_codes);
    lane.offset_lower = uniform(config_.offset_codes);
    lane.drift_timing = direction();
    lane.drift_upper = direction();
    lane.drift_lower = direction();
    lane.drift_phase_timing = phase(config_.timing_drift_clocks);
    lane.drift_phase_thr = phase(config_.threshold_drift_clocks);
    std::fill(std::begin(lane.drive_tag), std::end(lane.drive_tag), kNoTag);
  }
  for (TxLane& lane : tx_) {
    lane.skew = uniform(config_.skew_ui);
    lane.drift_timing = direction();
    lane.drift_phase = phase(config_.timing_drift_clocks);
  }
}

void Channel::set_rx_skew(int lane, double ui) {
  rx_.at(lane).skew = ui;
  rx_[lane].eye_valid = false;
}

void Channel::set_tx_skew(int lane, double ui) {
  tx_.at(lane).skew = ui;
  tx_[lane].eye_valid = false;
}

void Channel::set_offsets(int lane, double upper, double lower) {
  rx_.at(lane).offset_upper = upper;
  rx_[lane].offset_lower = lower;
  rx_[lane].eye_valid = false;
}

void Channel::set_rx_amplitude(int lane, double scale) {
  rx_.at(lane).amplitude = scale;
  rx_[lane].eye_valid = false;
}

void Channel::set_tx_amplitude(int lane, double scale) {
  tx_.at(lane).amplitude = scale;
  tx_[lane].eye_valid = false;
}

void Channel::set_closed(int lane, bool closed) {
  rx_.at(lane).closed = closed;
  rx_[lane].eye_valid = false;
}

void Channel::set_noise(double lsb) {
  config_.noise_lsb = lsb;
  invalidate_eyes();
}

void Channel::set_settle(int clocks) { config_.settle_clocks = clocks; }

void Channel::set_drift(bool enable) { config_.drift = enable; }

void Channel::set_drift_direction(DriftKind kind, int lane, int direction) {
  int sign = direction < 0 ? -1 : 1;
  switch (kind) {
    case DriftKind::RxTiming: rx_.at(lane).drift_timing = sign; break;
    case DriftKind::TxTiming: tx_.at(lane).drift_timing = sign; break;
    case DriftKind::Upper: rx_.at(lane).drift_upper = sign; break;
    case DriftKind::Lower: rx_.at(lane).drift_lower = sign; break;
  }
}

void Channel::reverse_drift_at(DriftKind kind, int lane, int64_t clock) {
  switch (kind) {
    case DriftKind::RxTiming: rx_.at(lane).reverse_timing = clock; break;
    case DriftKind::TxTiming: tx_.at(lane).reverse_timing = clock; break;
    case DriftKind::Upper: rx_.at(lane).reverse_upper = clock; break;
    case DriftKind::Lower: rx_.at(lane).reverse_lower = clock; break;
  }
}

int Channel::drift_direction(DriftKind kind, int lane) const {
  switch (kind) {
    case DriftKind::RxTiming: return rx_.at(lane).drift_timing;
    case DriftKind::TxTiming: return tx_.at(lane).drift_timing;
    case DriftKind::Upper: return rx_.at(lane).drift_upper;
    case DriftKind::Lower: return rx_.at(lane).drift_lower;
  }
  return 0;
}

void Channel::invalidate_eyes() {
  for (RxLane& lane : rx_) lane.eye_valid = false;
  for (TxLane& lane : tx_) lane.eye_valid = false;
}

// ----------------------------------------------------------------------------
// Random numbers
// ----------------------------------------------------------------------------
uint64_t Channel::random() {
  uint64_t result = rotl(rng_[1] * 5, 7) * 9;
  uint64_t t = rng_[1] << 17;
  rng_[2] ^= rng_[0];
  rng_[3] ^= rng_[1];
  rng_[1] ^= rng_[2];
  rng_[0] ^= rng_[3];
  rng_[2] ^= t;
  rng_[3] = rotl(rng_[3], 45);
  return result;
}

double Channel::gaussian() {
  if (gauss_left_ == 0) {
    gauss_bits_ = random();
    gauss_left_ = 4;
  }
  unsigned index = unsigned(gauss_bits_ & 0xFFFF);
  gauss_bits_ >>= 16;
  --gauss_left_;
  return noise_table_[index];
}

// ----------------------------------------------------------------------------
// Pulse shape
// ----------------------------------------------------------------------------
// The noise-free value at fraction u of symbol k is a weighted sum of the
// levels of symbols k-2 .. k+2. Each symbol is a flat pulse with linear
// edges of edge_ui, its level mixed with pre- and post-cursor ISI.
void Channel::weights(double amplitude, double u, double* w) const {
  double pre = config_.precursor;
  double post = config_.postcursor;
  double r = config_.edge_ui;
  double h = r / 2;
  double scale = amplitude * config_.level_lsb;
  for (int j = 0; j < 5; ++j) w[j] = 0.0;
  if (r > 0 && u < h) {
    double f = (u + h) / r;
    w[0] = (1 - f) * post;
    w[1] = (1 - f) + f * post;
    w[2] = (1 - f) * pre + f;
    w[3] = f * pre;
  } else if (r > 0 && u > 1 - h) {
    double g = (u - 1 + h) / r;
    w[1] = (1 - g) * post;
    w[2] = (1 - g) + g * post;
    w[3] = (1 - g) * pre + g;
    w[4] = g * pre;
  } else {
    w[1] = post;
    w[2] = 1.0;
    w[3] = pre;
  }
  for (int j = 0; j < 5; ++j) w[j] *= scale;
}

Channel::Extremes Channel::extremes(double amplitude, double u) const {
  double w[5];
  weights(amplitude, u, w);
  double spread = std::fabs(w[0]) + std::fabs(w[1]) + std::fabs(w[3]) +
                  std::fabs(w[4]);
  Extremes e;
  for (int a = -1; a <= 1; ++a) {
    e.high[a + 1] = w[2] * a + spread;
    e.low[a + 1] = w[2] * a - spread;
  }
  return e;
}

// Smallest distance of any symbol from the wrong side of either slicer, in
// LSB, for effective thresholds upper and lower
double Channel::slicer_margin(const Extremes& e, double upper,
                              double lower) const {
  double margin = e.low[2] - upper;
  margin = std::min(margin, upper - e.high[1]);
  margin = std::min(margin, upper - e.high[0]);
  margin = std::min(margin, e.low[1] - lower);
  margin = std::min(margin, e.low[2] - lower);
  margin = std::min(margin, lower - e.high[0]);
  return margin;
}

double Channel::dram_threshold() const { return config_.level_lsb / 2; }

// ----------------------------------------------------------------------------
// Analytic eyes
// ----------------------------------------------------------------------------
// The published eye is where the worst data pattern still leaves a margin of
// z sigma, z being the contour's Gaussian tail point. The horizontal run is
// taken at the vertical centres, which lie in the flat top of the pulse.
namespace {

struct VerticalEye {
  double upper_low, upper_high, lower_low, lower_high;
};

template <typename Margin>
bool find_run(Margin open, double* left, double* right) {
  const int steps = 1024;
  int best_start = -1;
  int best_length = 0;
  int start = -1;
  for (int i = 0; i <= steps; ++i) {
    bool ok = i < steps && open((i + 0.5) / steps);
    if (ok && start < 0) start = i;
    if (!ok && start >= 0) {
      if (i - start > best_length) {
        best_length = i - start;
        best_start = start;
      }
      start = -1;
    }
  }
  if (best_start < 0) return false;

  // Refine both edges by bisection
  double closed = best_start == 0 ? 0.0 : (best_start - 0.5) / steps;
  double inside = (best_start + 0.5) / steps;
  if (best_start > 0) {
    for (int k = 0; k < 40; ++k) {
      double mid = (closed + inside) / 2;
      if (open(mid)) inside = mid; else closed = mid;
    }
  } else {
    inside = 0.0;
  }
  *left = inside;
  int last = best_start + best_length - 1;
  inside = (last + 0.5) / steps;
  closed = last + 1 >= steps ? 1.0 : (last + 1.5) / steps;
  if (last + 1 < steps) {
    for (int k = 0; k < 40; ++k) {
      double mid = (closed + inside) / 2;
      if (open(mid)) inside = mid; else closed = mid;
    }
  } else {
    inside = 1.0;
  }
  *right = inside;
  return true;
}

}  // namespace

void Channel::compute_rx_eye(int index) {
  RxLane& lane = rx_[index];
  double amplitude = lane.closed ? 0.0 : lane.amplitude;
  double guard = z_contour_ * config_.noise_lsb;
  LaneEye eye;

  auto vertical = [&](double u) {
    Extremes e = extremes(amplitude, u);
    VerticalEye v;
    v.upper_low = std::max(e.high[1], e.high[0]) + guard;
    v.upper_high = e.low[2] - guard;
    v.lower_low = e.high[0] + guard;
    v.lower_high = std::min(e.low[1], e.low[2]) - guard;
    return v;
  };

  VerticalEye v = vertical(0.5);
  double upper = (v.upper_low + v.upper_high) / 2;
  double lower = (v.lower_low + v.lower_high) / 2;
  bool vertical_open = v.upper_high > v.upper_low && v.lower_high > v.lower_low;

  double left = 0.0;
  double right = 0.0;
  bool horizontal_open =
      vertical_open && find_run(
                           [&](double u) {
                             Extremes e = extremes(amplitude, u);
                             double m = slicer_margin(e, upper, lower);
                             return m > 0.0 && m >= guard;
                           },
                           &left, &right);
  double centre = horizontal_open ? (left + right) / 2 : 0.5;
  if (horizontal_open) v = vertical(centre);

  eye.open = horizontal_open && v.upper_high > v.upper_low &&
             v.lower_high > v.lower_low;
  eye.left_ui = lane.skew + left;
  eye.right_ui = lane.skew + right;
  eye.centre_ui = lane.skew + centre;

  // Code k compares at (k - 64) LSB plus the slicer's offset
  eye.upper_low = v.upper_low + 64 - lane.offset_upper;
  eye.upper_high = v.upper_high + 64 - lane.offset_upper;
  eye.lower_low = v.lower_low + 64 - lane.offset_lower;
  eye.lower_high = v.lower_high + 64 - lane.offset_lower;
  if (eye.open) {
    eye.upper_centre = (eye.upper_low + eye.upper_high) / 2;
    eye.lower_centre = (eye.lower_low + eye.lower_high) / 2;
  } else {
    eye.upper_centre = 64 + dram_threshold() - lane.offset_upper;
    eye.lower_centre = 64 - dram_threshold() - lane.offset_lower;
  }
  lane.eye = eye;
  lane.eye_valid = true;
}

void Channel::compute_tx_eye(int index) {
  TxLane& lane = tx_[index];
  double guard = z_contour_ * config_.noise_lsb;
  double threshold = dram_threshold();
  LaneEye eye;
  double left = 0.0;
  double right = 0.0;
  bool open = find_run(
      [&](double u) {
        Extremes e = extremes(lane.amplitude, u);
        double m = slicer_margin(e, threshold, -threshold);
        return m > 0.0 && m >= guard;
      },
      &left, &right);
  double centre = open ? (left + right) / 2 : 0.5;
  Extremes e = extremes(lane.amplitude, centre);
  eye.open = open;
  eye.left_ui = lane.skew + left;
  eye.right_ui = lane.skew + right;
  eye.centre_ui = lane.skew + centre;
  eye.upper_low = std::max(e.high[1], e.high[0]) + guard + 64;
  eye.upper_high = e.low[2] - guard + 64;
  eye.lower_low = e.high[0] + guard + 64;
  eye.lower_high = std::min(e.low[1], e.low[2]) - guard + 64;
  eye.upper_centre = 64 + threshold;
  eye.lower_centre = 64 - threshold;
  lane.eye = eye;
  lane.eye_valid = true;
}

const LaneEye& Channel::rx_eye(int lane) {
  if (!rx_.at(lane).eye_valid) compute_rx_eye(lane);
  return rx_[lane].eye;
}

const LaneEye& Channel::tx_eye(int lane) {
  if (!tx_.at(lane).eye_valid) compute_tx_eye(lane);
  return tx_[lane].eye;
}

double Channel::rx_centre_pi(int lane) {
  double steps = std::fmod(kPiSteps * rx_eye(lane).centre_ui, double(kPiSteps));
  return steps < 0 ? steps + kPiSteps : steps;
}

double Channel::read_phase_centre(int lane, int rl, int gate) {
  return kPiSteps * (40.0 * (rl - gate + 6) + rx_eye(lane).centre_ui);
}

double Channel::write_phase_centre(int lane) {
  return kPiSteps * (8.5 - tx_eye(lane).centre_ui);
}

double Channel::read_phase_formula(int rl, int gate, double skew_ui) {
  return kPiSteps * (40.0 * (rl - gate + 6) + skew_ui + 0.5);
}

double Channel::write_phase_formula(double skew_ui) {
  return kPiSteps * (8.0 - skew_ui);
}

bool Channel::rx_open_at(int index, double ui, int thr_upper, int thr_lower) {
  const RxLane& lane = rx_.at(index);
  double u = ui - lane.skew;
  if (u < 0.0 || u >= 1.0) return false;
  double amplitude = lane.closed ? 0.0 : lane.amplitude;
  Extremes e = extremes(amplitude, u);
  double upper = thr_upper - 64 + lane.offset_upper;
  double lower = thr_lower - 64 + lane.offset_lower;
  double m = slicer_margin(e, upper, lower);
  return m > 0.0 && m >= z_open_ * config_.noise_lsb;
}

double Channel::rx_bit_error_rate(int index, double ui, int thr_upper,
                                  int thr_lower, bool lower_slicer) {
  const RxLane& lane = rx_.at(index);
  double tau = ui - lane.skew;
  int64_t shift = floor_div(tau);
  double u = tau - double(shift);
  double w[5];
  weights(lane.closed ? 0.0 : lane.amplitude, u, w);
  double threshold = lower_slicer ? thr_lower - 64 + lane.offset_lower
                                  : thr_upper - 64 + lane.offset_upper;
  double sigma = config_.noise_lsb;

  // Window of the sampled symbol and its neighbours, oldest first. The
  // intended symbol sits at 2 - shift, or outside the window.
  double wrong = 0.0;
  int cases = 0;
  for (int window = 0; window < 243; ++window) {
    int levels[5];
    double value = 0.0;
    for (int j = 4, rest = window; j >= 0; --j, rest /= 3) {
      levels[j] = rest % 3 - 1;
      value += w[j] * levels[j];
    }
    double high = sigma > 0.0 ? 0.5 * std::erfc((threshold - value) / (sigma * std::sqrt(2.0)))
                              : (value > threshold ? 1.0 : 0.0);
    for (int intended = -1; intended <= 1; ++intended) {
      int level = (shift >= -2 && shift <= 2) ? levels[2 - shift] : intended;
      bool bit = lower_slicer ? level >= 0 : level > 0;
      wrong += bit ? 1.0 - high : high;
      ++cases;
      if (shift >= -2 && shift <= 2) break;
    }
  }
  return wrong / cases;
}

bool Channel::rx_open(int lane, int read_phase, int rl, int gate,
                      int thr_upper, int thr_lower) {
  double ui = read_phase / double(kPiSteps) - 40.0 * (rl - gate + 6);
  return rx_open_at(lane, ui, thr_upper, thr_lower);
}

bool Channel::tx_open_at(int index, double ui) {
  const TxLane& lane = tx_.at(index);
  double u = ui - lane.skew;
  if (u < 0.0 || u >= 1.0) return false;
  Extremes e = extremes(lane.amplitude, u);
  double threshold = dram_threshold();
  double m = slicer_margin(e, threshold, -threshold);
  return m > 0.0 && m >= z_open_ * config_.noise_lsb;
}

bool Channel::tx_open(int lane, int write_phase) {
  return tx_open_at(lane, 8.5 - write_phase / double(kPiSteps));
}

// ----------------------------------------------------------------------------
// Drift
// ----------------------------------------------------------------------------
void Channel::apply_drift(int64_t clock) {
  if (clock == last_drift_clock_) return;
  last_drift_clock_ = clock;
  if (!config_.drift) return;
  int64_t timing = config_.timing_drift_clocks;
  int64_t thr = config_.threshold_drift_clocks;
  for (RxLane& lane : rx_) {
    if (clock == lane.reverse_timing) lane.drift_timing = -lane.drift_timing;
    if (clock == lane.reverse_upper) lane.drift_upper = -lane.drift_upper;
    if (clock == lane.reverse_lower) lane.drift_lower = -lane.drift_lower;
    if (timing > 0 && (clock + lane.drift_phase_timing) % timing == 0) {
      lane.skew += lane.drift_timing / double(kPiSteps);
      lane.eye_valid = false;
      ++drift_steps_;
    }
    if (thr > 0 && (clock + lane.drift_phase_thr) % thr == 0) {
      lane.offset_upper += lane.drift_upper;
      lane.offset_lower += lane.drift_lower;
      lane.eye_valid = false;
      ++drift_steps_;
    }
  }
  for (TxLane& lane : tx_) {
    if (clock == lane.reverse_timing) lane.drift_timing = -lane.drift_timing;
    if (timing > 0 && (clock + lane.drift_phase) % timing == 0) {
      lane.skew += lane.drift_timing / double(kPiSteps);
      lane.eye_valid = false;
      ++drift_steps_;
    }
  }
}

// ----------------------------------------------------------------------------
// Receive direction
// ----------------------------------------------------------------------------
void Channel::drive(int lane, int64_t ui, int level) {
  RxLane& rx = rx_.at(lane);
  int slot = int(ui & (kRing - 1));
  rx.drive_tag[slot] = ui;
  if (ui > rx.driven_last) rx.driven_last = ui;
  rx.drive_level[slot] = int8_t(level < 0 ? -1 : (level > 0 ? 1 : 0));
}

void Channel::drive_symbols(int lane, int64_t first_ui,
                            const Symbols& symbols) {
  for (int j = 0; j < kSyms; ++j) drive(lane, first_ui + j, code_level(symbols[j]));
}

bool Channel::driven(int lane, int64_t ui) const {
  return rx_.at(lane).drive_tag[ui & (kRing - 1)] == ui;
}

bool Channel::driven_any(int index, int64_t first_ui, int count) const {
  const RxLane& lane = rx_.at(index);
  if (first_ui > lane.driven_last) return false;
  for (int64_t ui = first_ui; ui < first_ui + count; ++ui)
    if (lane.drive_tag[ui & (kRing - 1)] == ui) return true;
  return false;
}

int64_t Channel::rx_sample_of(int lane, int64_t dram_ui, int pi) const {
  return int64_t(std::ceil(double(dram_ui) + rx_.at(lane).skew -
                           pi / double(kPiSteps) - 1e-12));
}

void Channel::inject_rx(int lane, int64_t sample, uint8_t code) {
  rx_inject_.emplace(sample, std::make_pair(lane, int(code & 3)));
}

void Channel::prepare_tables(RxLane& lane, double u, double upper,
                             double lower) {
  double amplitude = lane.closed ? 0.0 : lane.amplitude;
  double sigma = config_.noise_lsb;
  if (u != lane.table_u || amplitude != lane.table_amplitude) {
    double w[5];
    weights(amplitude, u, w);
    for (int index = 0; index < 243; ++index) {
      double v = 0.0;
      int digits = index;
      for (int j = 4; j >= 0; --j, digits /= 3) v += w[j] * (digits % 3 - 1);
      lane.value[index] = v;
    }
    lane.table_u = u;
    lane.table_amplitude = amplitude;
    lane.decisions_valid = false;
  }
  if (!lane.decisions_valid || upper != lane.table_upper ||
      lower != lane.table_lower || sigma != lane.table_sigma) {
    double cut = noise_z_cut_ * sigma;
    for (int index = 0; index < 243; ++index) {
      double v = lane.value[index];
      bool noisy = sigma > 0 && (std::fabs(v - upper) < cut || std::fabs(v - lower) < cut);
      lane.decision[index] = noisy ? kNoisy : uint8_t((v > upper ? 2 : 0) | (v > lower ? 1 : 0));
    }
    lane.table_upper = upper;
    lane.table_lower = lower;
    lane.table_sigma = sigma;
    lane.decisions_valid = true;
  }
}

uint8_t Channel::slice(double value, double upper, double lower) {
  if (gauss_left_ == 0) {
    gauss_bits_ = random();
    gauss_left_ = 4;
  }
  value += config_.noise_lsb * noise_table_[gauss_bits_ & 0xFFFF];
  gauss_bits_ >>= 16;
  --gauss_left_;
  return uint8_t((value > upper ? 2 : 0) | (value > lower ? 1 : 0));
}

// An undriven, unterminated symbol samples at random and counts as level 0
// for its neighbours
void Channel::sample_floating(const int* levels, const double* w, double upper,
                              double lower, Symbols& out) {
  for (int i = 0; i < kSyms; ++i) {
    if (levels[i + 2] == kFloating) {
      out[i] = uint8_t(random() & 3);
      continue;
    }
    double v = 0.0;
    for (int j = 0; j < 5; ++j)
      if (levels[i + j] != kFloating) v += w[j] * levels[i + j];
    out[i] = config_.noise_lsb > 0 ? slice(v, upper, lower)
                                   : uint8_t((v > upper ? 2 : 0) | (v > lower ? 1 : 0));
  }
}

void Channel::rx_clock(int64_t clock, const uint8_t* rx_pi,
                       const uint8_t* thr_upper, const uint8_t* thr_lower,
                       uint32_t term_en, Symbols* rx_sym) {
  apply_drift(clock);

  for (int index = 0; index < kRxLanes; ++index) {
    RxLane& lane = rx_[index];
    int pi = rx_pi[index] & 63;
    int upper_code = thr_upper[index] & 127;
    int lower_code = thr_lower[index] & 127;
    if (lane.pi >= 0 && (pi != lane.pi || upper_code != lane.thr_upper ||
                         lower_code != lane.thr_lower)) {
      lane.garble_until = clock + config_.settle_clocks;
      ++lane.changes;
    }
    lane.pi = pi;
    lane.thr_upper = upper_code;
    lane.thr_lower = lower_code;
    Symbols& out = rx_sym[index];

    if (clock < lane.garble_until) {
      for (int i = 0; i < kSyms; i += 32) {
        uint64_t bits = random();
        for (int j = i; j < std::min(i + 32, kSyms); ++j, bits >>= 2)
          out[j] = uint8_t(bits & 3);
      }
      continue;
    }

    // Sample 40x + i falls at fraction u of DRAM symbol k0 + i
    double tau = 40.0 * clock + pi / double(kPiSteps) - lane.skew;
    int64_t k0 = floor_div(tau);
    double u = tau - double(k0);
    double upper = upper_code - 64 + lane.offset_upper;
    double lower = lower_code - 64 + lane.offset_lower;
    bool terminated = (term_en >> index) & 1;
    bool quiet = k0 - 2 > lane.driven_last;
    if (quiet && !terminated && config_.float_unterminated) {
      for (int i = 0; i < kSyms; i += 32) {
        uint64_t bits = random();
        for (int j = i; j < std::min(i + 32, kSyms); ++j, bits >>= 2)
          out[j] = uint8_t(bits & 3);
      }
      continue;
    }
    prepare_tables(lane, u, upper, lower);

    // Idle lane: every window is all middle level
    if (quiet) {
      const int middle = 121;
      uint8_t code = lane.decision[middle];
      for (int i = 0; i < kSyms; ++i)
        out[i] = code != kNoisy ? code : slice(lane.value[middle], upper, lower);
      continue;
    }

    int levels[kSyms + 4];
    bool floating = false;
    int idle = (terminated || !config_.float_unterminated) ? 0 : kFloating;
    for (int j = 0; j < kSyms + 4; ++j) {
      int64_t ui = k0 - 2 + j;
      int slot = int(ui & (kRing - 1));
      levels[j] = lane.drive_tag[slot] == ui ? lane.drive_level[slot] : idle;
      floating |= levels[j] == kFloating;
    }
    if (floating) {
      double w[5];
      weights(lane.closed ? 0.0 : lane.amplitude, u, w);
      sample_floating(levels, w, upper, lower, out);
      continue;
    }

    // Base-3 window of levels k-2 .. k+2, oldest in the top digit
    int window = 0;
    for (int j = 0; j < 4; ++j) window = window * 3 + levels[j] + 1;
    for (int i = 0; i < kSyms; ++i) {
      if (i > 0) window -= (levels[i - 1] + 1) * 81;
      window = window * 3 + levels[i + 4] + 1;
      uint8_t code = lane.decision[window];
      out[i] = code != kNoisy ? code : slice(lane.value[window], upper, lower);
    }
  }

  // Injected samples of this interval; older ones were missed
  int64_t first = 40 * clock;
  while (!rx_inject_.empty() && rx_inject_.begin()->first < first + kSyms) {
    auto entry = rx_inject_.begin();
    if (entry->first >= first) {
      int lane = entry->second.first;
      if (lane >= 0 && lane < kRxLanes)
        rx_sym[lane][entry->first - first] = uint8_t(entry->second.second);
    }
    rx_inject_.erase(entry);
  }
}

// ----------------------------------------------------------------------------
// Transmit direction
// ----------------------------------------------------------------------------
void Channel::tx_clock(int64_t clock, const Symbols* tx_sym, bool tx_en,
                       const uint8_t* tx_pi) {
  for (int index = 0; index < kTxLanes; ++index) {
    TxLane& lane = tx_[index];
    int pi = tx_pi[index] & 63;
    if (lane.pi >= 0 && pi != lane.pi) {
      lane.garble_until = clock + config_.settle_clocks;
      ++lane.changes;
    }
    lane.pi = pi;
    TxWord& word = lane.words[clock & (kTxWords - 1)];
    word.clock = clock;
    word.driven = tx_en;
    word.pi = uint8_t(pi);
    if (!tx_en) continue;
    if (clock < lane.garble_until) {
      for (int8_t& level : word.levels) level = int8_t(int(random() % 3) - 1);
      continue;
    }
    for (int i = 0; i < kSyms; ++i) {
      uint8_t code = tx_sym[index][i] & 3;
      if (code == kSymBubble) ++tx_bubbles_;
      word.levels[i] = int8_t(code_level(code));
    }
  }
}

int Channel::tx_level(const TxLane& lane, int64_t ui) const {
  int64_t clock = (ui >= 0 ? ui / 40 : (ui - 39) / 40) - 1;
  const TxWord& word = lane.words[clock & (kTxWords - 1)];
  if (word.clock != clock || !word.driven) return 0;
  return word.levels[ui - 40 * (clock + 1)];
}

double Channel::tx_phase(const TxLane& lane, int64_t ui) const {
  int64_t clock = (ui >= 0 ? ui / 40 : (ui - 39) / 40) - 1;
  const TxWord& word = lane.words[clock & (kTxWords - 1)];
  return word.clock == clock ? word.pi / double(kPiSteps) : 0.0;
}

void Channel::inject_tx(int lane, int64_t ui, int level) {
  tx_inject_.emplace(ui, std::make_pair(lane, level));
}

int Channel::dram_sample(int index, int64_t ui) {
  if (!tx_inject_.empty()) {
    auto range = tx_inject_.equal_range(ui);
    for (auto entry = range.first; entry != range.second; ++entry) {
      if (entry->second.first == index) {
        int level = entry->second.second;
        tx_inject_.erase(entry);
        return level;
      }
    }
    while (!tx_inject_.empty() && tx_inject_.begin()->first < ui - 4 * kSyms)
      tx_inject_.erase(tx_inject_.begin());
  }

  // Symbol k is launched at k + its clock's PI and arrives skew later
  TxLane& lane = tx_.at(index);
  double tau = double(ui) + 0.5 - lane.skew;
  int64_t k = floor_div(tau);
  if (tau - double(k) < tx_phase(lane, k)) --k;
  double u = tau - double(k) - tx_phase(lane, k);
  u = std::min(std::max(u, 0.0), kBelowOne);

  double* w = lane.weights;
  if (u != lane.weights_u || lane.amplitude != lane.weights_amplitude) {
    weights(lane.amplitude, u, w);
    lane.weights_u = u;
    lane.weights_amplitude = lane.amplitude;
  }
  double v = 0.0;
  for (int j = 0; j < 5; ++j) v += w[j] * tx_level(lane, k - 2 + j);
  if (config_.noise_lsb > 0) v += config_.noise_lsb * gaussian();
  double threshold = dram_threshold();
  return v > threshold ? 1 : (v > -threshold ? 0 : -1);
}

void Channel::dram_sample_burst(int index, int64_t first_ui, int* levels) {
  TxLane& lane = tx_.at(index);
  double threshold = dram_threshold();
  double sigma = config_.noise_lsb;
  double cut = noise_z_cut_ * sigma;
  const float* table = noise_table_;

  // Launched symbols around the burst, with their clock's phase
  const int margin = 8;
  int64_t base = first_ui + floor_div(-lane.skew) - margin;
  int span = kSyms + 2 * margin;
  int window[kSyms + 16 + 4];
  double phase[kSyms + 16 + 4];
  int64_t clock = (base - 2 >= 0 ? (base - 2) / 40 : (base - 2 - 39) / 40) - 1;
  int position = int(base - 2 - 40 * (clock + 1));
  for (int j = 0; j < span + 4; ++j) {
    const TxWord& word = lane.words[clock & (kTxWords - 1)];
    bool valid = word.clock == clock;
    window[j] = valid && word.driven ? word.levels[position] : 0;
    phase[j] = valid ? word.pi / double(kPiSteps) : 0.0;
    if (++position == kSyms) {
      position = 0;
      ++clock;
    }
  }

  for (int j = 0; j < kSyms; ++j) {
    int64_t ui = first_ui + j;
    double tau = double(ui) + 0.5 - lane.skew;
    int64_t k = floor_div(tau);
    int slot = int(k - base);
    if (slot < 1 || slot >= span) {
      levels[j] = dram_sample(index, ui);
      continue;
    }
    if (tau - double(k) < phase[slot + 2]) {
      --k;
      --slot;
    }
    double u = tau - double(k) - phase[slot + 2];
    u = std::min(std::max(u, 0.0), kBelowOne);
    double* w = lane.weights;
    if (u != lane.weights_u || lane.amplitude != lane.weights_amplitude) {
      weights(lane.amplitude, u, w);
      lane.weights_u = u;
      lane.weights_amplitude = lane.amplitude;
    }
    double v = w[0] * window[slot] + w[1] * window[slot + 1] + w[2] * window[slot + 2] +
               w[3] * window[slot + 3] + w[4] * window[slot + 4];
    if (sigma > 0 && std::fabs(std::fabs(v) - threshold) < cut) {
      if (gauss_left_ == 0) {
        gauss_bits_ = random();
        gauss_left_ = 4;
      }
      v += sigma * table[gauss_bits_ & 0xFFFF];
      gauss_bits_ >>= 16;
      --gauss_left_;
    }
    levels[j] = v > threshold ? 1 : (v > -threshold ? 0 : -1);
  }

  // Injected samples replace the channel's
  if (tx_inject_.empty()) return;
  for (int j = 0; j < kSyms; ++j) {
    auto range = tx_inject_.equal_range(first_ui + j);
    for (auto entry = range.first; entry != range.second; ++entry) {
      if (entry->second.first == index) {
        levels[j] = entry->second.second;
        tx_inject_.erase(entry);
        break;
      }
    }
  }
  while (!tx_inject_.empty() && tx_inject_.begin()->first < first_ui - 4 * kSyms)
    tx_inject_.erase(tx_inject_.begin());
}

// ----------------------------------------------------------------------------
// Pair errors
// ----------------------------------------------------------------------------
void Channel::set_pair_errors(int lane, double rate, uint8_t first,
                              uint8_t second) {
  if (rate < 0.0 || rate > 1.0)
    throw std::runtime_error("channel: pair error rate must lie in 0 to 1");
  PairErrors& errors = rx_.at(lane).errors;
  errors.rate = rate;
  errors.credit = 0.0;
  errors.first = first;
  errors.second = second;
}

uint32_t Channel::replaced_pairs(int lane, int64_t first_ui) const {
  const auto& bursts = rx_.at(lane).errors.bursts;
  auto found = bursts.find(first_ui);
  return found == bursts.end() ? 0 : found->second;
}

// ----------------------------------------------------------------------------
// Burst drive for the DRAM
// ----------------------------------------------------------------------------
bool Channel::drive_burst(int index, int64_t first_ui, const Symbols& symbols,
                          bool keep_driven) {
  RxLane& lane = rx_.at(index);

  // Pair errors of an open gate
  Symbols driven = symbols;
  PairErrors& errors = lane.errors;
  if (error_gate_ && errors.rate > 0.0) {
    uint32_t mask = 0;
    for (int pair = 0; pair < kPairs; ++pair) {
      errors.credit += errors.rate;
      if (errors.credit < 1.0 - 1e-9) continue;
      errors.credit -= 1.0;
      driven[2 * pair] = errors.first;
      driven[2 * pair + 1] = errors.second;
      mask |= 1u << pair;
    }
    if (mask) {
      errors.bursts[first_ui] = mask;
      errors.replaced += uint64_t(__builtin_popcount(mask));
    }
    while (!errors.bursts.empty() &&
           errors.bursts.begin()->first < first_ui - 40 * 4096)
      errors.bursts.erase(errors.bursts.begin());
  }

  bool collided = false;
  for (int j = 0; j < kSyms; ++j) {
    int64_t ui = first_ui + j;
    int slot = int(ui & (kRing - 1));
    if (lane.drive_tag[slot] == ui) {
      collided = true;
      if (keep_driven) continue;
    }
    lane.drive_tag[slot] = ui;
    lane.drive_level[slot] = int8_t(code_level(driven[j]));
  }
  if (first_ui + kSyms - 1 > lane.driven_last) lane.driven_last = first_ui + kSyms - 1;
  return collided;
}

}  // namespace pk

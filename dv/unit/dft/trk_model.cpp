// ============================================================================
// trk_model.cpp : drift tracker estimator against a statistical channel
// ============================================================================
#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <map>
#include <random>
#include <string>
#include <tuple>
#include <vector>

namespace {

// ----------------------------------------------------------------------------
// Channel statistics
// ----------------------------------------------------------------------------
// Pulse of the testbench channel: flat top with linear edges, one pre- and
// one post-cursor, Gaussian noise at the slicer, levels -1, 0, +1 uniform.
struct Pulse {
  double level     = 48.0;
  double precursor = 0.05;
  double postcursor = 0.05;
  double edge      = 0.6;
  double noise     = 1.4;
};

struct Rates {
  double symbol = 0.0;
  double upper  = 0.0;
  double lower  = 0.0;
};

double tail(double z) { return 0.5 * std::erfc(z / std::sqrt(2.0)); }

void weights(const Pulse& p, double u, double* w) {
  double h = p.edge / 2;
  for (int j = 0; j < 5; ++j) w[j] = 0.0;
  if (u < h) {
    double f = (u + h) / p.edge;
    w[0] = (1 - f) * p.postcursor;
    w[1] = (1 - f) + f * p.postcursor;
    w[2] = (1 - f) * p.precursor + f;
    w[3] = f * p.precursor;
  } else if (u > 1 - h) {
    double g = (u - 1 + h) / p.edge;
    w[1] = (1 - g) * p.postcursor;
    w[2] = (1 - g) + g * p.postcursor;
    w[3] = (1 - g) * p.precursor + g;
    w[4] = g * p.precursor;
  } else {
    w[1] = p.postcursor;
    w[2] = 1.0;
    w[3] = p.precursor;
  }
  for (int j = 0; j < 5; ++j) w[j] *= p.level;
}

// Error probabilities of one symbol sampled at fraction u of its UI, with
// the slicers at upper and lower LSB
Rates rates_exact(const Pulse& p, double u, double upper, double lower) {
  Rates r;
  if (u < 0.0 || u >= 1.0) {
    r.symbol = 2.0 / 3.0;
    r.upper  = 0.5;
    r.lower  = 0.5;
    return r;
  }
  double w[5];
  weights(p, u, w);
  for (int index = 0; index < 243; ++index) {
    double v      = 0.0;
    int    digits = index;
    int    centre = 0;
    for (int j = 4; j >= 0; --j, digits /= 3) {
      int a = digits % 3 - 1;
      v += w[j] * a;
      if (j == 2) centre = a;
    }
    double above_upper = tail((upper - v) / p.noise);
    double above_lower = tail((lower - v) / p.noise);
    double up_err = centre == 1 ? 1.0 - above_upper : above_upper;
    double lo_err = centre >= 0 ? 1.0 - above_lower : above_lower;
    // The two slicers see the same noise sample, so a symbol error is the
    // union of the bit errors, which for one noise draw never both happen
    // on the two sides of one level
    r.upper += up_err;
    r.lower += lo_err;
    r.symbol += std::min(1.0, up_err + lo_err);
  }
  r.upper /= 243;
  r.lower /= 243;
  r.symbol /= 243;
  return r;
}

// Probes repeat the same few points, so their rates are kept
Rates rates(const Pulse& p, double u, double upper, double lower) {
  static std::map<std::tuple<double, double, double>, Rates> kept;
  auto key = std::make_tuple(u, upper, lower);
  auto hit = kept.find(key);
  if (hit != kept.end()) return hit->second;
  if (kept.size() > 1000000) kept.clear();
  Rates r = rates_exact(p, u, upper, lower);
  kept.emplace(key, r);
  return r;
}

// ----------------------------------------------------------------------------
// Lane and tracker
// ----------------------------------------------------------------------------
enum Par { kRx = 0, kUp = 1, kLo = 2, kTx = 3 };

struct Config {
  int     seeds   = 8;
  int64_t clocks  = 500000;
  int     bursts  = 4;
  int     margin  = 3;  // D is half the trained width plus margin
  int     hyst    = 2;
  int     dead    = 1;  // vote only past this count difference
  int     strong  = 0;  // a difference past this votes twice
  int     joint   = 1;  // both thresholds probed by one pair
  int     pairs   = 2;  // dither pairs per receive gap
  int     verify  = 0;  // the gap after a swap has room for its verify only
  int     hold    = 0;  // gaps after a verify-only gap that keep their steps
  int     skip    = 0;  // a verify-only gap leaves the gap kind as it was
  int     split   = 0;  // one pair a receive gap: the next gap takes the other
  int     limit   = 3;
  int64_t settle  = 0;  // clocks before the first scored sample
  int     refresh = 1024;
  int     timing_drift = 10000;
  int     thr_drift    = 20000;
  Pulse   pulse;
};

struct Lane {
  double centre[4];   // analytic centre, codes
  int    drift[4];    // direction
  int64_t reverse[4]; // clock of a direction change, or -1
  int    live[4];
  int    shadow[4];
  int    lo[4], hi[4];  // trained edges
  int    acc[4];
  bool   tx = true;
};

struct Stats {
  double worst[4] = {0, 0, 0, 0};
  long   updates  = 0;
};

class Model {
 public:
  Model(const Config& config, uint64_t seed) : c_(config), rng_(seed) {}

  Stats run();

 private:
  int binomial(int n, double p) {
    std::binomial_distribution<int> d(n, std::min(1.0, std::max(0.0, p)));
    return d(rng_);
  }

  // Errors of one burst of lane l with parameter par probed at value
  int burst(const Lane& l, int par, int value) {
    int setting[4] = {l.live[0], l.live[1], l.live[2], l.live[3]};
    setting[par] = value;
    const Pulse& p = c_.pulse;
    if (par == kTx) {
      double u = 0.5 - (setting[kTx] - l.centre[kTx]) / 64.0;
      return binomial(40, rates(p, u, p.level / 2, -p.level / 2).symbol);
    }
    double u     = 0.5 + (setting[kRx] - l.centre[kRx]) / 64.0;
    double upper = p.level / 2 + (setting[kUp] - l.centre[kUp]);
    double lower = -p.level / 2 + (setting[kLo] - l.centre[kLo]);
    Rates r      = rates(p, u, upper, lower);
    if (par == kUp) return binomial(40, r.upper);
    if (par == kLo) return binomial(40, r.lower);
    return binomial(40, r.symbol);
  }

  int sum(const Lane& l, int par, int value) {
    int total = 0;
    for (int b = 0; b < c_.bursts; ++b) total += burst(l, par, value);
    return total;
  }

  void train(Lane& l, int par);
  void probe(Lane& l, int par);

  Config       c_;
  std::mt19937_64 rng_;
};

// Sweep of fifteen bursts per code, zero tolerance, centre of the longest
// passing run, as training does
void Model::train(Lane& l, int par) {
  int base  = int(std::lround(l.centre[par]));
  int best_lo = base, best_len = 0, start = -1;
  for (int code = base - 40; code <= base + 41; ++code) {
    bool pass = false;
    if (code <= base + 40) {
      int errors = 0;
      for (int b = 0; b < 15; ++b) errors += burst(l, par, code);
      pass = errors == 0;
    }
    if (pass && start < 0) start = code;
    if (!pass && start >= 0) {
      if (code - start > best_len) {
        best_len = code - start;
        best_lo  = start;
      }
      start = -1;
    }
  }
  l.lo[par]   = best_lo;
  l.hi[par]   = best_lo + best_len - 1;
  l.live[par] = l.lo[par] + (l.hi[par] - l.lo[par]) / 2;
  l.shadow[par] = l.live[par];
}

// One dither pair and its sign-sign vote. The lane's edge mode near a range
// end is not modelled, because no centre here comes near one.
void Model::probe(Lane& l, int par) {
  int half = (l.hi[par] - l.lo[par]) / 2;
  int d    = half + c_.margin;
  if (d <= 0) return;
  int plus  = sum(l, par, l.live[par] + d);
  int minus = sum(l, par, l.live[par] - d);
  int vote  = minus > plus + c_.dead ? 1 : plus > minus + c_.dead ? -1 : 0;
  if (c_.strong > 0 && std::abs(minus - plus) > c_.strong) vote *= 2;
  l.acc[par] += vote;
  if (l.acc[par] >= c_.hyst) {
    l.shadow[par] = l.live[par] + 1;
    l.acc[par]    = 0;
  } else if (l.acc[par] <= -c_.hyst) {
    l.shadow[par] = l.live[par] - 1;
    l.acc[par]    = 0;
  }
}

Stats Model::run() {
  Stats stats;
  std::vector<Lane> lanes(18);
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  for (int i = 0; i < 18; ++i) {
    Lane& l = lanes[i];
    l.tx = i < 16;
    l.centre[kRx] = 5000 + 64 * unit(rng_);
    l.centre[kUp] = 88 + 20 * (2 * unit(rng_) - 1);
    l.centre[kLo] = 40 + 20 * (2 * unit(rng_) - 1);
    l.centre[kTx] = 512 + 64 * unit(rng_);
    for (int p = 0; p < 4; ++p) l.live[p] = int(std::lround(l.centre[p]));
    for (int p = 0; p < 4; ++p) {
      l.drift[p]   = (rng_() & 1) ? 1 : -1;
      l.reverse[p] = (rng_() % 3 == 0) ? int64_t(rng_() % uint64_t(c_.clocks)) : -1;
      l.acc[p]     = 0;
      train(l, p);
    }
  }

  int64_t period[4] = {c_.timing_drift, c_.thr_drift, c_.thr_drift, c_.timing_drift};
  bool    pending   = false;
  int     keep      = 0;
  bool    write     = false;
  bool    order     = false;
  bool    second    = false;
  int     rx_gaps   = 0;
  int64_t next_gap  = c_.refresh;
  for (int64_t t = 1; t <= c_.clocks; ++t) {
    // Drift, one code per period
    for (Lane& l : lanes) {
      for (int p = 0; p < 4; ++p) {
        if (t == l.reverse[p]) l.drift[p] = -l.drift[p];
        if (t % period[p] == 0) l.centre[p] += l.drift[p];
      }
    }

    // Refresh gap, then the update window that swaps its steps in
    if (t == next_gap) {
      next_gap += c_.refresh;
      bool swapped = pending;
      if (pending) {
        for (Lane& l : lanes)
          for (int p = 0; p < 4; ++p) l.live[p] = l.shadow[p];
        ++stats.updates;
        pending = false;
      }
      // A gap that only verifies a swap lets the next gaps keep their
      // steps, which then go into one swap
      bool probe_gap = !(c_.verify && swapped);
      bool post      = keep == 0;
      if (!probe_gap) {
        keep = c_.hold;
      } else if (keep > 0) {
        --keep;
      }
      if (probe_gap) {
        bool thr_first = order && c_.pairs == 1;
        for (Lane& l : lanes) {
          if (write) {
            if (l.tx) probe(l, kTx);
          } else {
            for (int pair = 0; pair < c_.pairs; ++pair) {
              if ((pair == 0) != thr_first) {
                probe(l, kRx);
              } else {
                // The upper and lower slicers err independently, so one
                // pair of points can move both thresholds at once
                if (c_.joint || rx_gaps % 2 == 0) probe(l, kUp);
                if (c_.joint || rx_gaps % 2 == 1) probe(l, kLo);
              }
            }
          }
          if (post)
            for (int p = 0; p < 4; ++p) pending |= l.shadow[p] != l.live[p];
        }
      }

      // Next gap kind. With one pair in a receive gap and split set, the
      // receive kind holds for a second gap that probes the other pair.
      if (probe_gap || !c_.skip) {
        if (write) {
          write = false;
        } else if (c_.pairs == 1 && c_.split) {
          order = !order;
          write = second;
          second = !second;
        } else {
          write = true;
          if (rx_gaps++ % 2 == 1) order = !order;
        }
      }
    }

    if (t % 1000 == 0) {
      for (const Lane& l : lanes) {
        for (int p = 0; p < 4; ++p) {
          if (p == kTx && !l.tx) continue;
          double e = std::fabs(l.live[p] - l.centre[p]);
          if (t >= c_.settle) stats.worst[p] = std::max(stats.worst[p], e);
        }
      }
    }
  }
  return stats;
}

}  // namespace

int main(int argc, char** argv) {
  Config c;
  for (int i = 1; i < argc; ++i) {
    std::string arg(argv[i]);
    size_t      eq = arg.find('=');
    if (eq == std::string::npos) continue;
    std::string key = arg.substr(0, eq);
    double      value = std::atof(arg.c_str() + eq + 1);
    if (key == "seeds") c.seeds = int(value);
    else if (key == "clocks") c.clocks = int64_t(value);
    else if (key == "bursts") c.bursts = int(value);
    else if (key == "margin") c.margin = int(value);
    else if (key == "hyst") c.hyst = int(value);
    else if (key == "dead") c.dead = int(value);
    else if (key == "strong") c.strong = int(value);
    else if (key == "joint") c.joint = int(value);
    else if (key == "pairs") c.pairs = int(value);
    else if (key == "verify") c.verify = int(value);
    else if (key == "hold") c.hold = int(value);
    else if (key == "skip") c.skip = int(value);
    else if (key == "split") c.split = int(value);
    else if (key == "noise") c.pulse.noise = value;
    else if (key == "limit") c.limit = int(value);
    else if (key == "settle") c.settle = int64_t(value);
    else {
      std::fprintf(stderr, "trk_model: unknown option %s\n", key.c_str());
      return 2;
    }
  }

  static const char* names[4] = {"read phase", "upper thr.", "lower thr.", "write phase"};
  double worst[4] = {0, 0, 0, 0};
  long   updates  = 0;
  for (int seed = 1; seed <= c.seeds; ++seed) {
    Model model(c, uint64_t(seed));
    Stats s = model.run();
    std::printf("seed %d: largest error %.2f %.2f %.2f %.2f, %ld updates\n", seed, s.worst[0],
                s.worst[1], s.worst[2], s.worst[3], s.updates);
    for (int p = 0; p < 4; ++p) worst[p] = std::max(worst[p], s.worst[p]);
    updates += s.updates;
  }
  bool pass = true;
  for (int p = 0; p < 4; ++p) {
    std::printf("%-12s largest error %.2f\n", names[p], worst[p]);
    pass &= worst[p] <= c.limit;
  }
  std::printf("%s: %d seeds, %ld updates, limit %d\n", pass ? "pass" : "fail", c.seeds, updates,
              c.limit);
  return pass ? 0 : 1;
}

// ============================================================================
// trk_model.cpp : drift tracker estimator against a statistical channel
// ============================================================================
#include <algorithm>
#include <array>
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
  int     floor   = 2;   // D_FLOOR: closer to a range end the lane holds
  int     rail    = 0;   // thresholds start near the DAC ends and drift toward them
  int     episodes = 0;  // TRACK changed in episodes, as track_config_change does
  int     release = 0;   // earlier range-end rules, a mask of the bits below
  int     trace   = -1;  // lane whose threshold decisions are printed
  int     ends    = 0;   // judge only the thresholds within D of a range end
  int     cut     = 0;   // thresholds restored at eyes cut by the DAC ends
  int     inward  = 0;   // those eyes drift toward mid-range instead
  Pulse   pulse;
};

// Range-end rules of release 1.0: every pair fed the reference, a parameter
// without one voted at its trained edge against PASS_TOL, a clear ENABLE or
// a D_MARGIN change cleared the references, D was half the trained width
// plus D_MARGIN even where an edge lay on its range end, and a first
// one-sided sum became the reference whatever its size. kCutKeep alone
// sizes D of a parameter with a cut edge from its edges even while it holds
// a reference, as the lanes did before they kept the reference's distance.
// kFloorHold holds a setting closer than D_FLOOR to its end, as the lanes
// did before they probed its inward side. kZeroRef lets a quiet pair of no
// errors start a reference and votes no one-sided sum of zero against a
// reference of one or two, as the lanes did before every reference could
// vote both ways. kOneFirst lets the first one-sided sum alone form the
// reference and vote from the next sum on, as the lanes did before they
// averaged the next kAvgSums sums into it.
constexpr int kAllPairs  = 1;
constexpr int kEdgeVote  = 2;
constexpr int kClear     = 4;
constexpr int kCutHalf   = 8;
constexpr int kAnyFirst  = 16;
constexpr int kCutKeep   = 32;
constexpr int kFloorHold = 64;
constexpr int kZeroRef   = 128;
constexpr int kOneFirst  = 256;

// One-sided sums averaged into a reference after its first one
constexpr int kAvgSums = 2;

struct Lane {
  double centre[4];   // analytic centre, codes
  int    drift[4];    // direction
  int64_t reverse[4]; // clock of a direction change, or -1
  int    live[4];
  int    shadow[4];
  int    lo[4], hi[4];  // trained edges
  int    acc[4];
  int    ref[4];        // reference for one-sided votes
  int    ref_d[4];      // probe distance it was summed at
  bool   ref_ok[4];
  int    avg_left[4];   // one-sided sums still to average into a new reference
  bool   seek[4];       // first sums too small so far
  int    seek_d[4];     // distance of the next first sum
  bool   limit[4];      // limit flag
  bool   tx = true;
};

// Code range of each parameter; phases never come near their ends here
const int kMax[4] = {1 << 20, 127, 127, 1 << 20};

struct Stats {
  double worst[4]  = {0, 0, 0, 0};
  long   updates   = 0;
  double inward    = 0.0;  // summed offset toward mid-range, thresholds near an end
  long   one_sided = 0;    // samples of those
  double edge_worst = 0.0; // their largest error
  double cut_worst  = 0.0; // largest threshold error against the clipped centre
  int    cut_over   = 0;   // thresholds over the limit at some sample
  int    cut_count  = 0;   // thresholds judged
  int    past_end   = 0;   // thresholds whose centre ended past a range end
  int    held       = 0;   // of those, the ones with the limit flag at the end
};

class Model {
 public:
  Model(const Config& config, uint64_t seed) : c_(config), rng_(seed), margin_(config.margin) {}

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
  int  reach(const Lane& l, int par) const;
  void probe(Lane& l, int par);
  int  vote_pair(Lane& l, int par, int d);
  int  vote_one_sided(Lane& l, int par, int d, int side);

  Config       c_;
  std::mt19937_64 rng_;
  int          margin_ = 3;   // D_MARGIN in force
  int64_t      now_    = 0;
  int          lane_   = 0;
};

// Sweep of fifteen bursts per code, zero tolerance, centre of the longest
// passing run, as training does
void Model::train(Lane& l, int par) {
  int base  = int(std::lround(l.centre[par]));
  int best_lo = base, best_len = 0, start = -1;
  for (int code = base - 40; code <= base + 41; ++code) {
    bool pass = false;
    if (code <= base + 40 && code >= 0 && code <= kMax[par]) {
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

// A pair votes toward the side with fewer errors. A pair off the centre by e
// sums E(D+e) + E(D-e), which grows steeply with e, so only a pair that
// casts no vote, taken near the centre, feeds the reference. Release 1.0
// averaged every pair into it. A quiet pair of no errors does not start a
// reference, so no reference is zero, which no one-sided sum could undercut.
int Model::vote_pair(Lane& l, int par, int d) {
  int plus  = sum(l, par, l.live[par] + d);
  int minus = sum(l, par, l.live[par] - d);
  int vote  = minus > plus + c_.dead ? 1 : plus > minus + c_.dead ? -1 : 0;
  if (c_.strong > 0 && std::abs(minus - plus) > c_.strong) vote *= 2;
  int  both  = plus + minus;
  bool same  = l.ref_ok[par] && l.ref_d[par] == d;
  bool quiet = vote == 0 && (both > 0 || same || (c_.release & kZeroRef));
  if (quiet || (c_.release & kAllPairs)) {
    l.ref[par]      = same ? (l.ref[par] + both + 1) / 2 : both;
    l.ref_d[par]    = d;
    l.ref_ok[par]   = true;
    l.seek[par]     = false;
    l.avg_left[par] = 0;
  }
  if (c_.trace == lane_ && par != kRx && par != kTx) {
    std::printf("t=%lld par=%d pair live=%d centre=%.2f d=%d sums=%d,%d ref=%d vote=%d\n",
                (long long)now_, par, l.live[par], l.centre[par], d, plus, minus, l.ref[par], vote);
  }
  return vote;
}

// Both points on the open side, side +1 when the plus side is closed. The
// sum of eight bursts is compared with the reference, with twice the pair's
// dead band. A sum of zero also votes away from the rail, because the
// averaging of quiet pairs can leave a reference of one or two, which no sum
// could otherwise undercut. Release 1.0 probed the trained edge instead while
// it had no reference and voted against PASS_TOL (0). The new rules keep the
// distance of the reference and take the first sum after training as the
// reference, once it exceeds twice the dead band. A smaller first sum moves
// the points of the next one a code further out. The next two sums average
// into a new reference and cast no vote, because one sum of eight bursts
// can sit two or three errors below its mean and then holds the setting
// toward the rail.
int Model::vote_one_sided(Lane& l, int par, int d, int side) {
  int vote = 0;
  int both = 0;
  bool by_ref = l.ref_ok[par];
  int  at     = 0;
  if ((c_.release & kEdgeVote) && !by_ref) {
    int half_lo = (l.hi[par] - l.lo[par]) / 2;
    int half_hi = (l.hi[par] - l.lo[par]) - half_lo;
    at          = side > 0 ? l.live[par] - half_lo : l.live[par] + half_hi;
    int p1      = sum(l, par, at);
    int p2      = sum(l, par, at);
    both        = p1 + p2;
    bool fail   = p1 > 0 && p2 > 0;
    bool pass   = p1 == 0 && p2 == 0;
    vote        = fail ? side : pass ? -side : 0;
  } else {
    bool far  = l.seek[par] && l.seek_d[par] > d;
    int  dist = by_ref ? l.ref_d[par] : far ? l.seek_d[par] : d;
    at        = l.live[par] - side * dist;
    both      = sum(l, par, at) + sum(l, par, at);
    if (!by_ref && both <= 2 * c_.dead && !(c_.release & kAnyFirst)) {
      l.seek[par]   = true;
      l.seek_d[par] = dist + 1;
    } else if (!by_ref) {
      l.ref[par]      = both;
      l.ref_d[par]    = dist;
      l.ref_ok[par]   = true;
      l.seek[par]     = false;
      l.avg_left[par] = (c_.release & kOneFirst) ? 0 : kAvgSums;
    } else if (l.avg_left[par] > 0) {
      l.ref[par] = (l.ref[par] + both + 1) / 2;
      l.avg_left[par]--;
    } else if (both > l.ref[par] + 2 * c_.dead) {
      vote = side;
    } else if (both + 2 * c_.dead < l.ref[par] ||
               (both == 0 && l.ref[par] > 0 && !(c_.release & kZeroRef))) {
      vote = -side;
    }
  }
  if (c_.trace == lane_ && (par == kUp || par == kLo)) {
    std::printf("t=%lld par=%d one-sided live=%d centre=%.2f at=%d sum=%d ref=%d%s vote=%d\n",
                (long long)now_, par, l.live[par], l.centre[par], at, both, l.ref[par],
                by_ref ? "" : " (none)", vote);
  }
  return vote;
}

// Probe distance D. An edge on its range end is where the sweep stopped, so
// with one edge cut D reaches D_MARGIN past the other edge from the live
// value, and never less than half the width. Once that parameter holds a
// reference, D is the distance the reference was summed at.
int Model::reach(const Lane& l, int par) const {
  int  half   = (l.hi[par] - l.lo[par]) / 2;
  bool cut_hi = l.hi[par] == kMax[par];
  bool cut_lo = l.lo[par] == 0;
  int  span   = cut_hi ? l.live[par] - l.lo[par] : l.hi[par] - l.live[par];
  if (!(c_.release & kCutHalf) && cut_hi != cut_lo) {
    if (l.ref_ok[par] && !(c_.release & kCutKeep)) return l.ref_d[par];
    if (span > half) return span + margin_;
  }
  return half + margin_;
}

// One probe and its sign-sign step. A side closer to its range end than D
// is not probed. Closer than D_FLOOR to an end, only the inward side is
// probed and only a vote away from that end counts, so the setting can
// still follow an eye that moves back. The limit flag, once set, stays.
void Model::probe(Lane& l, int par) {
  int d = reach(l, par);
  if (d <= 0) return;
  int  room_hi = kMax[par] - l.live[par];
  int  room_lo = l.live[par];
  bool near_hi = room_hi < c_.floor;
  bool near_lo = room_lo < c_.floor;
  bool clip_hi = room_hi < d || near_hi;
  bool clip_lo = room_lo < d || near_lo;
  l.limit[par] = l.limit[par] || near_hi || near_lo || (clip_hi && clip_lo);
  if (clip_hi && clip_lo) return;
  if ((near_hi || near_lo) && (c_.release & kFloorHold)) return;
  int vote = clip_hi ? vote_one_sided(l, par, d, 1)
           : clip_lo ? vote_one_sided(l, par, d, -1)
                     : vote_pair(l, par, d);
  if ((near_hi && vote > 0) || (near_lo && vote < 0)) vote = 0;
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
  std::vector<std::array<bool, 4>> over(18, {false, false, false, false});
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  for (int i = 0; i < 18; ++i) {
    Lane& l = lanes[i];
    l.tx = i < 16;
    l.centre[kRx] = 5000 + 64 * unit(rng_);
    l.centre[kUp] = 88 + 20 * (2 * unit(rng_) - 1);
    l.centre[kLo] = 40 + 20 * (2 * unit(rng_) - 1);
    l.centre[kTx] = 512 + 64 * unit(rng_);
    for (int p = 0; p < 4; ++p) {
      l.drift[p]   = (rng_() & 1) ? 1 : -1;
      l.reverse[p] = (rng_() % 3 == 0) ? int64_t(rng_() % uint64_t(c_.clocks)) : -1;
    }

    // Threshold centres stay within codes 12 to 115, as in the testbench's
    // drift plan, turning back at a reversal. With rail set, both
    // thresholds end there, at the ends.
    double codes = double(c_.clocks) / c_.thr_drift;
    for (int p : {kUp, kLo}) {
      int    toward = p == kUp ? 1 : -1;
      auto   inside = [&](int dir) {
        double turn = l.reverse[p] < 0 ? codes : double(l.reverse[p]) / c_.thr_drift;
        double peak = l.centre[p] + dir * turn;
        double end  = peak - dir * (codes - turn);
        return std::min(peak, end) >= 12.0 && std::max(peak, end) <= 115.0;
      };
      if (!inside(l.drift[p])) l.drift[p] = -l.drift[p];
      if (!inside(l.drift[p])) {
        l.reverse[p] = -1;
        if (!inside(l.drift[p])) l.drift[p] = -l.drift[p];
      }
      if (c_.rail) {
        l.centre[p]  = (p == kUp ? 115.0 : 12.0) - toward * (codes + 4 * unit(rng_));
        l.drift[p]   = toward;
        l.reverse[p] = -1;
      }

      // Eyes 3.5 codes inside the DAC ends, so the sweep stops at the end
      if (c_.cut) {
        l.centre[p]  = p == kUp ? 123.5 : 4.5;
        l.drift[p]   = c_.inward ? -toward : toward;
        l.reverse[p] = -1;
      }
    }
    for (int p = 0; p < 4; ++p) l.live[p] = int(std::lround(l.centre[p]));
    for (int p = 0; p < 4; ++p) {
      l.acc[p]      = 0;
      l.ref[p]      = 0;
      l.ref_d[p]    = 0;
      l.ref_ok[p]   = false;
      l.avg_left[p] = 0;
      l.seek[p]     = false;
      l.seek_d[p]   = 0;
      l.limit[p]    = false;
      train(l, p);
    }

    // Thresholds restored at the centres, rounded toward the DAC ends, with
    // the edges that the sweep measured
    if (c_.cut) {
      l.live[kUp]   = int(std::ceil(l.centre[kUp]));
      l.live[kLo]   = int(std::floor(l.centre[kLo]));
      l.shadow[kUp] = l.live[kUp];
      l.shadow[kLo] = l.live[kLo];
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
  // TRACK changes as track_config_change makes them: rounds of six episodes
  // in a shuffled order, each change a few gaps after the last. Only ENABLE
  // and D_MARGIN act on the model, the other four episodes take their time.
  // Each entry is a gap number and the margin from it, 0 for ENABLE clear.
  std::vector<std::pair<int64_t, int>> changes;
  if (c_.episodes) {
    int64_t gap   = 16;
    auto    ahead = [&](int low, int high) {
      gap += low + int64_t(rng_() % uint64_t(high - low + 1));
      return gap;
    };
    int gaps = int(c_.clocks / c_.refresh);
    while (gap + 24 < gaps) {
      int order[6] = {0, 1, 2, 3, 4, 5};
      std::shuffle(order, order + 6, rng_);
      for (int kind : order) {
        if (gap + 24 >= gaps) break;
        switch (kind) {
          case 0: ahead(3, 6); ahead(2, 3); ahead(2, 6); break;  // HYSTERESIS raised
          case 1: ahead(3, 6); ahead(2, 6); ahead(2, 3); break;  // HYSTERESIS lowered
          case 2: {                                              // D_MARGIN
            int raised = c_.margin + 1 + int(rng_() & 1);
            changes.emplace_back(ahead(3, 6), raised);
            if (raised == c_.margin + 2 && (rng_() & 1))
              changes.emplace_back(ahead(2, 5), c_.margin + 1);
            changes.emplace_back(ahead(2, 5), c_.margin);
            break;
          }
          case 3: ahead(3, 6); ahead(2, 5); break;               // D_FLOOR
          case 4: ahead(3, 6); ahead(2, 5); ahead(2, 5); break;  // RANGE
          default:                                               // ENABLE
            changes.emplace_back(ahead(3, 6), 0);
            changes.emplace_back(ahead(1, 2), -1);
            break;
        }
      }
    }
  }
  size_t  next_change = 0;
  int64_t gap_number  = 0;
  bool    enabled     = true;
  for (int64_t t = 1; t <= c_.clocks; ++t) {
    now_ = t;
    // Drift, one code per period
    for (Lane& l : lanes) {
      for (int p = 0; p < 4; ++p) {
        if (t == l.reverse[p]) l.drift[p] = -l.drift[p];
        if (t % period[p] == 0) l.centre[p] += l.drift[p];
      }
    }

    // Refresh gap, then the update window that swaps its steps in
    bool gap = t == next_gap;
    if (gap) {
      next_gap += c_.refresh;

      // A clear ENABLE drops the votes and the steps not yet swapped in.
      // Release 1.0 also cleared the references there and at every
      // D_MARGIN change.
      ++gap_number;
      while (next_change < changes.size() && changes[next_change].first == gap_number) {
        int  to    = changes[next_change++].second;
        bool clear = (c_.release & kClear) && to != -1;
        if (to == 0) {
          enabled = false;
          pending = false;
        } else if (to == -1) {
          enabled = true;
        } else {
          margin_ = to;
        }
        for (Lane& l : lanes) {
          for (int p = 0; p < 4; ++p) {
            if (to == 0) {
              l.acc[p]    = 0;
              l.shadow[p] = l.live[p];
            }
            if (clear) l.ref_ok[p] = false;
          }
        }
      }
    }

    if (gap && enabled) {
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
        lane_ = 0;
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
          ++lane_;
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

          // Offset toward the middle of the range of a threshold whose
          // centre lies within D of a range end
          if (p != kUp && p != kLo) continue;
          double clipped = std::min(double(kMax[p]), std::max(0.0, l.centre[p]));
          double off     = std::fabs(l.live[p] - clipped);
          if (t >= c_.settle) {
            stats.cut_worst = std::max(stats.cut_worst, off);
            if (off > c_.limit) over[&l - &lanes[0]][p] = true;
          }
          int  d       = reach(l, p);
          bool clip_hi = kMax[p] - l.centre[p] < d;
          bool clip_lo = l.centre[p] < d;
          if (clip_hi == clip_lo) continue;
          double inward = clip_hi ? l.centre[p] - l.live[p] : l.live[p] - l.centre[p];
          stats.inward += inward;
          stats.one_sided++;
          if (t >= c_.settle) stats.edge_worst = std::max(stats.edge_worst, e);
        }
      }
    }
  }
  // A threshold whose centre has passed a range end must be flagged at the limit
  for (const Lane& l : lanes) {
    for (int p : {kUp, kLo}) {
      stats.cut_count++;
      if (over[&l - &lanes[0]][p]) stats.cut_over++;
      if (l.centre[p] <= kMax[p] && l.centre[p] >= 0) continue;
      stats.past_end++;
      if (l.limit[p]) stats.held++;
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
    else if (key == "floor") c.floor = int(value);
    else if (key == "rail") c.rail = int(value);
    else if (key == "episodes") c.episodes = int(value);
    else if (key == "release") c.release = int(value);
    else if (key == "trace") c.trace = int(value);
    else if (key == "ends") c.ends = int(value);
    else if (key == "cut") c.cut = int(value);
    else if (key == "inward") c.inward = int(value);
    else {
      std::fprintf(stderr, "trk_model: unknown option %s\n", key.c_str());
      return 2;
    }
  }

  static const char* names[4] = {"read phase", "upper thr.", "lower thr.", "write phase"};
  double worst[4]  = {0, 0, 0, 0};
  long   updates   = 0;
  double inward     = 0.0;
  long   one_sided  = 0;
  double edge_worst = 0.0;
  double cut_worst  = 0.0;
  int    cut_over   = 0;
  int    cut_count  = 0;
  int    past_end   = 0;
  int    held       = 0;
  for (int seed = 1; seed <= c.seeds; ++seed) {
    Model model(c, uint64_t(seed));
    Stats s = model.run();
    std::printf("seed %d: largest error %.2f %.2f %.2f %.2f, %ld updates\n", seed, s.worst[0],
                s.worst[1], s.worst[2], s.worst[3], s.updates);
    for (int p = 0; p < 4; ++p) worst[p] = std::max(worst[p], s.worst[p]);
    updates += s.updates;
    inward += s.inward;
    one_sided += s.one_sided;
    edge_worst = std::max(edge_worst, s.edge_worst);
    cut_worst  = std::max(cut_worst, s.cut_worst);
    cut_over += s.cut_over;
    cut_count += s.cut_count;
    past_end += s.past_end;
    held += s.held;
  }
  if (one_sided > 0) {
    std::printf("thresholds within D of a range end: %ld samples, mean offset toward mid-range "
                "%.2f codes, largest error %.2f\n", one_sided, inward / one_sided, edge_worst);
  }
  if (c.cut) {
    std::printf("thresholds against their centres clipped to the DAC range: largest error %.2f, "
                "%d of %d over %d at some sample, %d of %d past an end flagged at the limit\n",
                cut_worst, cut_over, cut_count, c.limit, held, past_end);
  }
  bool judge_all = !c.ends && !c.cut;
  bool pass      = (!c.ends || edge_worst <= c.limit) &&
              (!c.cut || (cut_worst <= c.limit && held == past_end));
  for (int p = 0; p < 4; ++p) {
    std::printf("%-12s largest error %.2f\n", names[p], worst[p]);
    pass &= !judge_all || worst[p] <= c.limit;
  }
  const char* scope = c.cut    ? " for the thresholds at cut edges"
                      : c.ends ? " for the thresholds within D of a range end"
                               : "";
  std::printf("%s: %d seeds, %ld updates, limit %d%s\n", pass ? "pass" : "fail", c.seeds, updates,
              c.limit, scope);
  return pass ? 0 : 1;
}

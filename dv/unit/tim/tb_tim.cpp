// ============================================================================
// tb_tim.cpp : timing lane testbench and sweep centre model
// ============================================================================

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vpk_tim_lane.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

// ----------------------------------------------------------------------------
// Lane constants
// ----------------------------------------------------------------------------
static const int ERR_MAX    = 1023;
static const int RES_MAX    = 63;
static const int SETTLE_MAX = 16;

// ============================================================================
// Sweep model
// ============================================================================
// Runs, crossings and edges of one sweep as the design description gives
// them (timing training, crossing centre) and the interface specification
// places the edges (EDGE registers).
struct Sweep {
  std::vector<int> errors;
  int pass_tol    = 0;
  int cross_level = 0;
  int sweep_lo    = 0;
  int phase_max   = 0;
};

struct Result {
  int best_len = 0;
  int mid_idx  = 0;
  int centre   = 0;
  int edge_lo  = 0;
  int edge_hi  = 0;
  bool crossing = false;
};

// First of the longest runs of points at or below the level
static void longest_run(const std::vector<int>& errors, int level, int& start, int& length) {
  start  = 0;
  length = 0;
  int run = 0;
  for (int i = 0; i < (int)errors.size(); i++) {
    run = errors[i] <= level ? run + 1 : 0;
    if (run > length) {
      length = run;
      start  = i - run + 1;
    }
  }
}

// Quarter-step fraction q of the crossing between a passing count p and a
// failing count f, with the crossing (2q + 1)/8 of a step from p
static int fraction(int pass, int fail, int level) {
  return (fail + 3 * pass < 4 * level) + (fail + pass < 2 * level) +
         (3 * fail + pass < 4 * level);
}

static Result expect(const Sweep& sweep) {
  const std::vector<int>& e = sweep.errors;
  const int n = (int)e.size();
  Result r;

  int best_start = 0;
  longest_run(e, sweep.pass_tol, best_start, r.best_len);
  const int half = (r.best_len - 1) / 2;
  r.mid_idx = best_start + half;

  // Crossing run with both edges inside the sweep
  int lo = 0, length = 0;
  longest_run(e, sweep.cross_level, lo, length);
  const int hi = lo + length - 1;
  r.crossing = length > 0 && lo > 0 && hi < n - 1 && sweep.pass_tol < sweep.cross_level;

  int index = r.mid_idx;
  if (r.crossing) {
    const int a = fraction(e[lo], e[lo - 1], sweep.cross_level);
    const int b = fraction(e[hi], e[hi + 1], sweep.cross_level);
    // Midpoint in eighths of a step, rounded to the nearest step, a tie up
    const int eighths = 4 * (lo + hi) + (b - a);
    index = (eighths + 4) / 8;
  }

  r.centre  = std::min(sweep.sweep_lo + index, sweep.phase_max);
  r.edge_lo = std::max(r.centre - half, 0);
  r.edge_hi = std::min(r.centre - half + r.best_len - 1, sweep.phase_max);
  return r;
}

// ============================================================================
// Bench
// ============================================================================
class Bench {
 public:
  Bench(VerilatedContext* context, uint64_t seed) : context_(context), rng_(seed) {
    dut_ = std::make_unique<Vpk_tim_lane>(context_);
    dut_->clk = 0;
    dut_->rst_n = 0;
    dut_->clear = 0;
    dut_->res_valid = 0;
    dut_->res_last = 0;
    dut_->res_err = 0;
    dut_->eval();
  }

  ~Bench() { dut_->final(); }

  void reset() {
    dut_->rst_n = 0;
    for (int i = 0; i < 3; i++) step();
    dut_->rst_n = 1;
    step();
  }

  void step() {
    dut_->clk = 1;
    dut_->eval();
    dut_->clk = 0;
    dut_->eval();
    clocks_++;
  }

  int rand_int(int low, int high) {
    return std::uniform_int_distribution<int>(low, high)(rng_);
  }

  bool chance(double p) { return std::uniform_real_distribution<double>(0, 1)(rng_) < p; }

  void fail(const char* text) {
    std::printf("ERROR clock %llu: %s\n", (unsigned long long)clocks_, text);
    errors_++;
  }

  // One sweep, each point's count split over up to four results. A lane
  // fresh from reset must stand as after a clear, so a sweep straight after
  // a reset may start without one.
  void run_sweep(const Sweep& sweep, int number, bool cleared, int first = 0) {
    dut_->pass_tol = sweep.pass_tol;
    dut_->cross_level = sweep.cross_level;
    dut_->sweep_lo = sweep.sweep_lo;
    dut_->phase_max = sweep.phase_max;
    dut_->point_idx = 0;
    dut_->clear = cleared;
    step();
    dut_->clear = 0;
    step();

    for (int i = first; i < (int)sweep.errors.size(); i++) {
      dut_->point_idx = i;
      int left = sweep.errors[i];
      const int parts = std::max(rand_int(1, 4), (left + RES_MAX - 1) / RES_MAX);
      for (int k = 0; k < parts; k++) {
        const int last = k == parts - 1;
        const int count = last ? left : rand_int(0, std::min(left, RES_MAX));
        left -= count;
        dut_->res_valid = 1;
        dut_->res_last = last;
        dut_->res_err = count;
        step();
        dut_->res_valid = 0;
        dut_->res_last = 0;
        dut_->res_err = 0;
        if (chance(0.3)) step();
      }
      int waited = 0;
      do {
        step();
      } while (!dut_->settled && ++waited < SETTLE_MAX);
      if (!dut_->settled) fail("lane not settled after a point");
      const bool pass = sweep.errors[i] <= sweep.pass_tol;
      if (dut_->point_pass != pass) fail("point pass differs from PASS_TOL");
    }
    step();
    step();

    const Result want = expect(sweep);
    char text[256];
    bool match = dut_->best_len == want.best_len;
    if (want.best_len > 0) {
      match = match && dut_->mid_idx == want.mid_idx && dut_->centre == want.centre &&
              dut_->edge_lo == want.edge_lo && dut_->edge_hi == want.edge_hi;
    }
    if (!match) {
      std::snprintf(text, sizeof text,
                    "sweep %d: run %d mid %d centre %d edges %d..%d, want run %d mid %d "
                    "centre %d edges %d..%d (%s centre)",
                    number, (int)dut_->best_len, (int)dut_->mid_idx, (int)dut_->centre,
                    (int)dut_->edge_lo, (int)dut_->edge_hi, want.best_len, want.mid_idx,
                    want.centre, want.edge_lo, want.edge_hi,
                    want.crossing ? "crossing" : "error-free");
      fail(text);
      std::printf("  PASS_TOL %d level %d errors", sweep.pass_tol, sweep.cross_level);
      for (int e : sweep.errors) std::printf(" %d", e);
      std::printf("\n");
    }
    if (want.crossing) crossings_++;
  }

  int errors() const { return errors_; }
  int crossings() const { return crossings_; }
  uint64_t clocks() const { return clocks_; }

 private:
  VerilatedContext* context_;
  std::unique_ptr<Vpk_tim_lane> dut_;
  std::mt19937_64 rng_;
  uint64_t clocks_ = 0;
  int errors_ = 0;
  int crossings_ = 0;
};

// ============================================================================
// Sweep shapes
// ============================================================================
// An eye with edges of their own slopes and noise, sometimes split by a
// failing point or followed by a second, shorter opening
static Sweep eye_sweep(Bench& b) {
  Sweep s;
  const int n = b.rand_int(6, 48);
  s.cross_level = b.rand_int(5, 60);
  s.pass_tol = b.chance(0.15) ? b.rand_int(s.cross_level, s.cross_level + 8) :
                                b.rand_int(0, std::min(4, s.cross_level - 1));
  const int open_lo = b.rand_int(-2, n / 2);
  const int open_hi = b.rand_int(open_lo, n + 1);
  const int slope_lo = b.rand_int(1, 40);
  const int slope_hi = b.rand_int(1, 40);
  const int noise = b.rand_int(0, 6);
  for (int i = 0; i < n; i++) {
    int e = 0;
    if (i < open_lo) e = slope_lo * (open_lo - i);
    if (i > open_hi) e = slope_hi * (i - open_hi);
    e += b.rand_int(0, noise);
    s.errors.push_back(std::min(e, 4 * RES_MAX));
  }
  if (b.chance(0.3)) s.errors[b.rand_int(0, n - 1)] = b.rand_int(s.cross_level + 1, 200);
  if (b.chance(0.3)) {
    const int at = b.rand_int(0, n - 1);
    const int width = b.rand_int(1, 4);
    for (int i = at; i < std::min(n, at + width); i++) s.errors[i] = b.rand_int(0, s.cross_level);
  }
  s.phase_max = b.chance(0.5) ? 5183 : 1023;
  s.sweep_lo = b.chance(0.2) ? s.phase_max - b.rand_int(0, n) : b.rand_int(0, s.phase_max - n);
  return s;
}

// Counts drawn freely about the level
static Sweep random_sweep(Bench& b) {
  Sweep s;
  const int n = b.rand_int(2, 40);
  s.cross_level = b.rand_int(5, 100);
  s.pass_tol = b.rand_int(0, s.cross_level + 4);
  for (int i = 0; i < n; i++) s.errors.push_back(b.rand_int(0, 2 * s.cross_level + 2));
  s.phase_max = 5183;
  s.sweep_lo = b.rand_int(0, s.phase_max);
  return s;
}

// ============================================================================
// Runner
// ============================================================================
int main(int argc, char** argv) {
  std::string test = "centre";
  std::string coverage = "coverage.dat";
  uint64_t seed = 1;
  for (int a = 1; a < argc; a++) {
    if (!std::strncmp(argv[a], "+test=", 6)) test = argv[a] + 6;
    if (!std::strncmp(argv[a], "+seed=", 6)) seed = std::strtoull(argv[a] + 6, nullptr, 10);
    if (!std::strncmp(argv[a], "+coverage=", 10)) coverage = argv[a] + 10;
  }
  if (test != "centre") {
    std::printf("FAIL %s: no such test\n", test.c_str());
    return 2;
  }

  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->randSeed((int)seed);
  context->fatalOnError(false);

  int sweeps = 0;
  Bench bench(context.get(), seed);
  bench.reset();
  for (; sweeps < 600; sweeps++) {
    const Sweep sweep = bench.chance(0.7) ? eye_sweep(bench) : random_sweep(bench);
    bench.run_sweep(sweep, sweeps, sweeps % 10 != 0);
    if (sweeps % 10 == 9) bench.reset();
  }

  // Reset state of the sweep. A sweep that ends on a clean point, then a
  // reset and a sweep fed from its second point with no clear, which must
  // see the reset's count before that point as the largest.
  for (int trial = 0; trial < 200; trial++, sweeps++) {
    Sweep primer = eye_sweep(bench);
    primer.errors.back() = 0;
    bench.run_sweep(primer, sweeps, true);
    bench.reset();
    Sweep sweep = eye_sweep(bench);
    sweep.errors[0] = ERR_MAX;
    bench.run_sweep(sweep, ++sweeps, false, 1);
  }

#if VM_COVERAGE
  context->coveragep()->write(coverage.c_str());
#endif

  const bool pass = bench.errors() == 0 && bench.crossings() > sweeps / 5 && !context->gotError();
  if (bench.crossings() <= sweeps / 5) std::printf("ERROR too few sweeps with a crossing centre\n");
  std::printf("%s %s seed %llu: %llu clocks, %d sweeps, %d crossing centres, %d errors\n",
              pass ? "PASS" : "FAIL", test.c_str(), (unsigned long long)seed,
              (unsigned long long)bench.clocks(), sweeps, bench.crossings(), bench.errors());
  return pass ? 0 : 1;
}

// ============================================================================
// tests_eye.cpp : eye scan, aggressor and victim pattern tests
// ============================================================================
#include <algorithm>
#include <array>
#include <cmath>
#include <cstdio>
#include <functional>
#include <set>
#include <string>
#include <vector>

#include "Vpk_slice.h"
#include "ctrl.h"
#include "harness.h"
#include "pk_regs.h"
#include "tests.h"
#include "tlm.h"

namespace pk {

const std::vector<TestInfo>& eye_tests();

namespace {

constexpr int      kPhases      = 64;
constexpr int      kCodes       = 128;
constexpr int      kPoints      = kPhases * kCodes;
constexpr int      kRamWords    = kPoints / 4;
constexpr int      kTypeRetrain = 1;
constexpr int      kTypeEye     = 2;
constexpr uint32_t kAllLanes    = (1u << kRxLanes) - 1;
constexpr double   kTargetSteps = 2.0;
constexpr double   kTargetCodes = 2.0;

// A point must read zero below this expected count and nonzero above the
// next, so a correct scan fails neither check in practice. A point passes
// with at most one error, and the model's edge is where a pass is as likely
// as a fail (a Poisson count of mean 1.678). A single stray error near the
// edge then moves the measured edge by a code only rarely.
constexpr double kCleanBelow    = 1e-6;
constexpr double kFailAbove     = 20.0;
constexpr double kSaturateAbove = 400.0;
constexpr int    kPassCount     = 1;
constexpr double kEdgeCount     = 1.678;

// ============================================================================
// Set-up
// ============================================================================
HarnessConfig eye_config(const TestArgs& args) {
  HarnessConfig config;
  config.seed         = args.seed;
  config.channel.seed = args.seed;
  return config;
}

bool train_from_reset(Harness& h, const char* test) {
  h.reset();
  h.program_timing();
  h.disable_tracking();
  h.set_watchdog(600000);
  h.apb().wr(PK_REG_CTRL, PK_CTRL_TRAIN_START);
  bool done = h.run_until([&] { return h.init_complete(); }, 420000);
  if (!h.check(done, "%s: training not complete within 420,000 clocks", test)) return false;
  h.read_latency();
  return true;
}

int bursts_of(int field) { return field == 0 ? 1 : field; }

// Clocks one scan holds the bus, with room for REF and the drain
uint64_t scan_limit(Harness& h, int bursts) {
  const SliceTiming& t = h.timing();
  return static_cast<uint64_t>(kPoints) *
             static_cast<uint64_t>(bursts_of(bursts) + t.settle + t.cmd_delay +
                                   h.restored_gate() + 12) * 3 / 2 +
         20000;
}

// ============================================================================
// Port watch
// ============================================================================
// Records every PHY-update request, and while an eye-scan window is granted
// checks that only the scanned slicer and the read phase of the scanned lane
// move.
class EyeWatch {
 public:
  struct Window {
    int     type  = 0;
    int64_t rise  = -1;
    int64_t grant = -1;
    int64_t fall  = -1;
    bool    granted() const { return grant >= 0; }
    bool    done() const { return fall >= 0; }
  };

  explicit EyeWatch(Harness& h) : h_(h) {
    h.add_monitor([this] { step(); });
  }

  std::vector<Window> windows;
  uint64_t            foreign_changes = 0;   // other lanes or the other slicer
  int64_t             first_foreign   = -1;
  std::set<int>       pi_seen;
  std::set<int>       code_seen;

  void arm(int lane, bool lower, const AfeCodes& reference) {
    lane_      = lane;
    lower_     = lower;
    reference_ = reference;
    foreign_changes = 0;
    first_foreign   = -1;
    pi_seen.clear();
    code_seen.clear();
  }

  // Index of the first window of a type at or after index from, or -1
  int find(int type, size_t from) const {
    for (size_t i = from; i < windows.size(); ++i) {
      if (windows[i].type == type) return static_cast<int>(i);
    }
    return -1;
  }
  bool active() const { return !windows.empty() && !windows.back().done(); }

 private:
  void step() {
    const int64_t clock = static_cast<int64_t>(h_.now());
    const bool    req   = h_.phyupd_req();
    const bool    ack   = h_.dut().dfi_phyupd_ack;
    if (req && !active()) {
      Window window;
      window.type = h_.phyupd_type();
      window.rise = clock;
      windows.push_back(window);
    }
    if (!active()) return;
    Window& window = windows.back();
    if (req && ack && !window.granted()) window.grant = clock;
    if (!req) {
      window.fall = clock;
      return;
    }
    if (window.type != kTypeEye || !window.granted() || lane_ < 0) return;

    const AfeCodes& codes = h_.codes();
    bool            moved = false;
    for (int lane = 0; lane < kRxLanes; ++lane) {
      if (lane != lane_ && !codes.rx_equal(reference_, lane)) moved = true;
    }
    for (int lane = 0; lane < kTxLanes; ++lane) {
      if (!codes.tx_equal(reference_, lane)) moved = true;
    }
    if (lower_ ? codes.upper[lane_] != reference_.upper[lane_]
               : codes.lower[lane_] != reference_.lower[lane_]) {
      moved = true;
    }
    if (moved) {
      if (foreign_changes == 0) first_foreign = clock;
      ++foreign_changes;
    }
    pi_seen.insert(codes.rx_pi[lane_]);
    code_seen.insert(lower_ ? codes.lower[lane_] : codes.upper[lane_]);
  }

  Harness& h_;
  int      lane_  = -1;
  bool     lower_ = false;
  AfeCodes reference_;
};

// ============================================================================
// Registers
// ============================================================================
struct Settings {
  std::array<uint32_t, kRxLanes> live_rx{}, shadow_rx{}, prev_rx{};
  std::array<uint32_t, kTxLanes> live_tx{}, shadow_tx{}, prev_tx{};
};

Settings read_settings(Harness& h) {
  Settings s;
  Apb&     apb = h.apb();
  for (int lane = 0; lane < kRxLanes; ++lane) {
    s.live_rx[lane]   = apb.lane_rd(lane, PK_LN_LIVE_RX);
    s.shadow_rx[lane] = apb.lane_rd(lane, PK_LN_SHADOW_RX);
    s.prev_rx[lane]   = apb.lane_rd(lane, PK_LN_PREV_RX);
    if (lane < kTxLanes) {
      s.live_tx[lane]   = apb.lane_rd(lane, PK_LN_LIVE_TX);
      s.shadow_tx[lane] = apb.lane_rd(lane, PK_LN_SHADOW_TX);
      s.prev_tx[lane]   = apb.lane_rd(lane, PK_LN_PREV_TX);
    }
  }
  return s;
}

void check_settings_kept(Harness& h, const Settings& before, const char* test, const char* when) {
  Settings after = read_settings(h);
  int      bad   = 0;
  for (int lane = 0; lane < kRxLanes && bad < 4; ++lane) {
    bool same = after.live_rx[lane] == before.live_rx[lane] &&
                after.shadow_rx[lane] == before.shadow_rx[lane] &&
                after.prev_rx[lane] == before.prev_rx[lane];
    if (lane < kTxLanes) {
      same = same && after.live_tx[lane] == before.live_tx[lane] &&
             after.shadow_tx[lane] == before.shadow_tx[lane] &&
             after.prev_tx[lane] == before.prev_tx[lane];
    }
    if (!same) ++bad;
    h.check(same,
            "%s: %s lane %d settings changed, live/shadow/prev rx 0x%08x/0x%08x/0x%08x were "
            "0x%08x/0x%08x/0x%08x",
            test, when, lane, after.live_rx[lane], after.shadow_rx[lane], after.prev_rx[lane],
            before.live_rx[lane], before.shadow_rx[lane], before.prev_rx[lane]);
  }
}

uint32_t eye_cfg(int lane, bool lower, int bursts) {
  return (static_cast<uint32_t>(lane) & 0x1Fu) | (lower ? 1u << 8 : 0u) |
         ((static_cast<uint32_t>(bursts) & 0xFu) << 12);
}

using EyeMap = std::array<uint8_t, kPoints>;  // index phase * 128 + code

EyeMap read_ram(Harness& h) {
  EyeMap map{};
  for (int word = 0; word < kRamWords; ++word) {
    uint32_t value = h.apb().rd(static_cast<uint16_t>(PK_EYE_RAM_BASE + 4 * word));
    int      phase = word / 32;
    for (int k = 0; k < 4; ++k) {
      int code = 4 * (word % 32) + k;
      map[static_cast<size_t>(phase * kCodes + code)] = static_cast<uint8_t>(value >> (8 * k));
    }
  }
  return map;
}

// ============================================================================
// Model of one scan
// ============================================================================
// Expected count of every point from the channel model: the scanned slicer
// bit's error share at the point's sample instant and code, the other slicer
// held at its live code, times the symbols probed.
struct ScanModel {
  int                       lane       = 0;
  bool                      lower      = false;
  int                       bursts     = 1;
  int                       live_phase = 0;
  int                       other_code = 0;
  std::array<double, kPoints> expected{};

  int phase_of(int index) const { return std::max(0, std::min(5183, live_phase - 32 + index)); }
};

double phase_ui(Harness& h, int phase) {
  return phase / 64.0 - 40.0 * (h.timing().rl - h.restored_gate() + 6);
}

ScanModel model_scan(Harness& h, int lane, bool lower, int bursts, uint32_t live_rx) {
  ScanModel model;
  model.lane       = lane;
  model.lower      = lower;
  model.bursts     = bursts_of(bursts);
  model.live_phase = static_cast<int>(PK_LN_RX_PHASE(live_rx));
  model.other_code = static_cast<int>(lower ? PK_LN_RX_UPPER(live_rx) : PK_LN_RX_LOWER(live_rx));
  for (int p = 0; p < kPhases; ++p) {
    double ui = phase_ui(h, model.phase_of(p));
    for (int code = 0; code < kCodes; ++code) {
      int    upper = lower ? model.other_code : code;
      int    low   = lower ? code : model.other_code;
      double rate  = h.channel().rx_bit_error_rate(lane, ui, upper, low, lower);
      model.expected[static_cast<size_t>(p * kCodes + code)] = 40.0 * model.bursts * rate;
    }
  }
  return model;
}

struct Edges {
  tlm::Run phase;  // phase indices, at the row's code
  tlm::Run code;   // codes, at the column's phase index
};

// Every point against its expected count, then the edges of the passing
// region through the model's centre against the model's own edges at the
// scan's depth. The published edges of the eye are printed beside them. At
// one burst a point the counts near an edge grow by only about half a count
// a code, so a correct scan lands 3 codes off in a few percent of columns and
// the edges are checked only from 4 bursts a point up.
void check_scan(Harness& h, const EyeMap& map, const ScanModel& model, const char* test) {
  const bool edges = model.bursts >= 4;
  const char* eye = model.lower ? "lower" : "upper";

  // Every point
  int clean_bad = 0, fail_bad = 0, saturate_bad = 0, range_bad = 0, clean_points = 0,
      fail_points = 0;
  int first_clean = -1, first_fail = -1, first_saturate = -1, first_range = -1;
  int ceiling = std::min(255, 40 * model.bursts);
  for (int index = 0; index < kPoints; ++index) {
    double expected = model.expected[static_cast<size_t>(index)];
    int    count    = map[static_cast<size_t>(index)];
    if (expected < kCleanBelow) {
      ++clean_points;
      if (count != 0 && clean_bad++ == 0) first_clean = index;
    }
    if (expected > kFailAbove) {
      ++fail_points;
      if (count == 0 && fail_bad++ == 0) first_fail = index;
    }
    if (expected > kSaturateAbove && count != 255 && saturate_bad++ == 0) first_saturate = index;
    if (count > ceiling && range_bad++ == 0) first_range = index;
  }
  auto where = [](int index) { return std::make_pair(index / kCodes, index % kCodes); };
  h.note("%s: lane %d %s eye, %d points expected clean, %d expected failing", test, model.lane,
         eye, clean_points, fail_points);
  h.check(clean_points > 200 && fail_points > 200,
          "%s: lane %d %s eye model gives only %d clean and %d failing points", test, model.lane,
          eye, clean_points, fail_points);
  if (clean_bad) {
    auto at = where(first_clean);
    h.fail("%s: lane %d %s eye, %d points well inside the eye read nonzero, first phase index %d "
           "code %d reads %d, expected %.2g",
           test, model.lane, eye, clean_bad, at.first, at.second,
           map[static_cast<size_t>(first_clean)],
           model.expected[static_cast<size_t>(first_clean)]);
  }
  if (fail_bad) {
    auto at = where(first_fail);
    h.fail("%s: lane %d %s eye, %d points well outside the eye read 0, first phase index %d code "
           "%d, expected %.1f",
           test, model.lane, eye, fail_bad, at.first, at.second,
           model.expected[static_cast<size_t>(first_fail)]);
  }
  if (saturate_bad) {
    auto at = where(first_saturate);
    h.fail("%s: lane %d %s eye, %d points not saturated at 255, first phase index %d code %d "
           "reads %d, expected %.0f",
           test, model.lane, eye, saturate_bad, at.first, at.second,
           map[static_cast<size_t>(first_saturate)],
           model.expected[static_cast<size_t>(first_saturate)]);
  }
  if (range_bad) {
    auto at = where(first_range);
    h.fail("%s: lane %d %s eye, %d counts above %d symbols probed, first phase index %d code %d "
           "reads %d",
           test, model.lane, eye, range_bad, 40 * model.bursts, at.first, at.second,
           map[static_cast<size_t>(first_range)]);
  }

  // Row through the model's threshold centre, column through its phase centre
  const LaneEye& published = h.channel().rx_eye(model.lane);
  double         centre_code = model.lower ? published.lower_centre : published.upper_centre;
  double         centre_phase =
      h.channel().read_phase_centre(model.lane, h.timing().rl, h.restored_gate());
  int row    = std::max(0, std::min(kCodes - 1, static_cast<int>(std::lround(centre_code))));
  int column = std::max(
      0, std::min(kPhases - 1,
                  static_cast<int>(std::lround(centre_phase - (model.live_phase - 32)))));

  std::vector<bool> seen_row(kPhases), model_row(kPhases), seen_column(kCodes),
      model_column(kCodes);
  for (int p = 0; p < kPhases; ++p) {
    size_t index   = static_cast<size_t>(p * kCodes + row);
    seen_row[static_cast<size_t>(p)]  = map[index] <= kPassCount;
    model_row[static_cast<size_t>(p)] = model.expected[index] < kEdgeCount;
  }
  for (int code = 0; code < kCodes; ++code) {
    size_t index = static_cast<size_t>(column * kCodes + code);
    seen_column[static_cast<size_t>(code)]  = map[index] <= kPassCount;
    model_column[static_cast<size_t>(code)] = model.expected[index] < kEdgeCount;
  }
  tlm::Run seen_phase = tlm::longest_run(seen_row), want_phase = tlm::longest_run(model_row);
  tlm::Run seen_code = tlm::longest_run(seen_column), want_code = tlm::longest_run(model_column);

  int    origin  = model.live_phase - 32;
  double pub_left =
      centre_phase + 64.0 * (published.left_ui - published.centre_ui) - origin;
  double pub_right =
      centre_phase + 64.0 * (published.right_ui - published.centre_ui) - origin;
  double pub_low  = model.lower ? published.lower_low : published.upper_low;
  double pub_high = model.lower ? published.lower_high : published.upper_high;
  h.note("%s: lane %d %s eye, live phase %d, row code %d: passing phases %d..%d, model %d..%d, "
         "published contour %.1f..%.1f (phase index)",
         test, model.lane, eye, model.live_phase, row, seen_phase.first, seen_phase.last,
         want_phase.first, want_phase.last, pub_left, pub_right);
  h.note("%s: lane %d %s eye, column phase index %d: passing codes %d..%d, model %d..%d, "
         "published contour %.1f..%.1f",
         test, model.lane, eye, column, seen_code.first, seen_code.last, want_code.first,
         want_code.last, pub_low, pub_high);

  if (!edges) return;
  bool phase_ok = seen_phase.width() > 0 && want_phase.width() > 0 &&
                  std::abs(seen_phase.first - want_phase.first) <= kTargetSteps &&
                  std::abs(seen_phase.last - want_phase.last) <= kTargetSteps;
  h.check(phase_ok, "%s: lane %d %s eye passing phase run %d..%d, model %d..%d, allowed %.0f steps",
          test, model.lane, eye, seen_phase.first, seen_phase.last, want_phase.first,
          want_phase.last, kTargetSteps);
  bool code_ok = seen_code.width() > 0 && want_code.width() > 0 &&
                 std::abs(seen_code.first - want_code.first) <= kTargetCodes &&
                 std::abs(seen_code.last - want_code.last) <= kTargetCodes;
  h.check(code_ok, "%s: lane %d %s eye passing code run %d..%d, model %d..%d, allowed %.0f codes",
          test, model.lane, eye, seen_code.first, seen_code.last, want_code.first, want_code.last,
          kTargetCodes);

  // Counts and expected counts around each edge of a failing run
  auto around = [&](const char* what, int centre, int stride, int base, int limit) {
    std::string line;
    for (int i = std::max(0, centre - 3); i <= std::min(limit - 1, centre + 3); ++i) {
      size_t index = static_cast<size_t>(base + i * stride);
      char   item[48];
      std::snprintf(item, sizeof item, " %d:%d/%.2f", i, map[index], model.expected[index]);
      line += item;
    }
    h.note("%s: %s, index:count/expected%s", test, what, line.c_str());
  };
  if (!phase_ok) {
    around("row, first phase", want_phase.first, kCodes, row, kPhases);
    around("row, last phase", want_phase.last, kCodes, row, kPhases);
  }
  if (!code_ok) {
    around("column, low code", want_code.first, 1, column * kCodes, kCodes);
    around("column, high code", want_code.last, 1, column * kCodes, kCodes);
  }
}

// ============================================================================
// One scan through the registers
// ============================================================================
struct ScanRequest {
  int  lane         = 0;
  bool lower        = false;
  int  bursts       = 1;  // EYE_CFG.BURSTS field
  int  poll_clocks  = 25000;
  bool check_result = true;

  // Set to take over a request already raised, from this window index on
  bool   start        = true;
  size_t first_window = 0;

  // Called once, this many clocks after the grant, while the scan runs
  uint64_t              act_after = 0;
  std::function<void()> act;
};

struct ScanOutcome {
  bool     granted    = false;
  bool     ended      = false;
  int      window     = -1;
  int64_t  act_clock  = -1;  // clock the action's access completed
  uint32_t eye_status = 0;
  uint32_t irq_status = 0;
  int      rdtr       = 0;
};

int rdtr_between(Harness& h, int64_t from, int64_t to) {
  int count = 0;
  for (const DramCommand& command : h.dram().commands()) {
    if (command.op == kOpRdtr && command.clock > from && command.clock <= to) ++count;
  }
  return count;
}

ScanOutcome run_scan(Harness& h, EyeWatch& watch, const ScanRequest& request, const char* test) {
  ScanOutcome outcome;
  Apb&        apb = h.apb();
  const char* eye = request.lower ? "lower" : "upper";

  AfeCodes before = h.codes();
  size_t   first  = request.first_window;
  watch.arm(request.lane, request.lower, before);
  if (request.start) {
    apb.wr(PK_REG_EYE_CFG, eye_cfg(request.lane, request.lower, request.bursts));
    apb.wr(PK_REG_IRQ_STATUS, 0xFFFFFFFFu);
    first = watch.windows.size();
    apb.wr(PK_REG_CTRL, PK_CTRL_EYE_START);
    uint32_t status = apb.rd(PK_REG_EYE_STATUS);
    int64_t  read   = static_cast<int64_t>(h.now()) - 1;
    int      index  = watch.find(kTypeEye, first);
    bool     before_grant =
        index < 0 || !watch.windows[static_cast<size_t>(index)].granted() ||
        watch.windows[static_cast<size_t>(index)].grant >= read;
    h.check((status & PK_EYE_PENDING) || !before_grant,
            "%s: EYE_STATUS 0x%x in clock %lld after EYE_START, PENDING clear before the grant",
            test, status, static_cast<long long>(read));
  }

  // Request and grant
  bool raised = h.run_until([&] { return watch.find(kTypeEye, first) >= 0; }, 4000);
  if (!h.check(raised, "%s: no eye-scan request within 4,000 clocks of EYE_START", test)) {
    return outcome;
  }
  outcome.window = watch.find(kTypeEye, first);
  size_t slot    = static_cast<size_t>(outcome.window);
  outcome.granted =
      h.run_until([&] { return watch.windows[slot].granted() || watch.windows[slot].done(); },
                  4000) &&
      watch.windows[slot].granted();
  if (!h.check(outcome.granted, "%s: eye-scan request not granted", test)) return outcome;

  // Running: busy, RAM closed to reads, lane and slicer in EYE_STATUS
  uint64_t limit     = scan_limit(h, request.bursts);
  int64_t  grant     = watch.windows[slot].grant;
  bool     act_done  = !request.act;
  h.set_watchdog(limit + 50000);
  while (!watch.windows[slot].done() && h.now() - static_cast<uint64_t>(grant) < limit) {
    uint64_t wait = request.poll_clocks;
    if (!act_done) {
      uint64_t due = static_cast<uint64_t>(grant) + request.act_after;
      wait         = due > h.now() ? std::min<uint64_t>(wait, due - h.now()) : 0;
    }
    h.run_until([&] { return watch.windows[slot].done(); }, wait);
    if (watch.windows[slot].done()) break;
    if (!act_done && h.now() >= static_cast<uint64_t>(grant) + request.act_after) {
      request.act();
      outcome.act_clock = static_cast<int64_t>(h.now());
      act_done          = true;
      continue;
    }
    {
      uint32_t busy = apb.rd(PK_REG_STATUS);
      if (watch.windows[slot].done()) break;
      h.check(busy & PK_STATUS_EYE_BUSY, "%s: STATUS 0x%x without EYE_BUSY while the scan runs",
              test, busy);
      uint32_t running = apb.rd(PK_REG_EYE_STATUS);
      h.check(PK_EYE_LANE(running) == static_cast<uint32_t>(request.lane) &&
                  ((running & PK_EYE_LOWER) != 0) == request.lower,
              "%s: EYE_STATUS 0x%x during the scan, lane %d %s eye requested", test, running,
              request.lane, eye);
      bool     error = false;
      uint32_t word  = apb.read(static_cast<uint16_t>(PK_EYE_RAM_BASE + 4 * (h.now() % kRamWords)),
                                &error);
      if (watch.windows[slot].done()) break;
      h.check(error && word == 0,
              "%s: RAM read during the scan gave pslverr %d data 0x%08x, expected an error and 0",
              test, error, word);
    }
  }
  outcome.ended = watch.windows[slot].done();
  if (!h.check(outcome.ended, "%s: eye-scan window still open %llu clocks after the grant", test,
               static_cast<unsigned long long>(limit))) {
    return outcome;
  }
  const EyeWatch::Window& window = watch.windows[slot];
  outcome.rdtr = rdtr_between(h, window.grant, window.fall + h.timing().cmd_delay);
  h.note("%s: lane %d %s eye scan, BURSTS %d, request %lld, grant %lld, fall %lld (%lld clocks), "
         "%d RDTR",
         test, request.lane, eye, request.bursts, static_cast<long long>(window.rise),
         static_cast<long long>(window.grant), static_cast<long long>(window.fall),
         static_cast<long long>(window.fall - window.grant), outcome.rdtr);

  h.run(8);
  outcome.eye_status = apb.rd(PK_REG_EYE_STATUS);
  outcome.irq_status = apb.rd(PK_REG_IRQ_STATUS);
  uint32_t busy      = apb.rd(PK_REG_STATUS);
  h.check(!(busy & PK_STATUS_EYE_BUSY), "%s: STATUS 0x%x, EYE_BUSY still set after the scan",
          test, busy);
  h.check(!(outcome.eye_status & PK_EYE_PENDING), "%s: EYE_STATUS 0x%x, PENDING after the scan",
          test, outcome.eye_status);
  h.check(outcome.irq_status & PK_IRQ_EYE_DONE, "%s: IRQ_STATUS 0x%x without EYE_DONE", test,
          outcome.irq_status);
  h.check(h.codes() == before, "%s: AFE codes after the scan differ from the live codes before",
          test);
  h.check(watch.foreign_changes == 0,
          "%s: %llu clocks of the scan moved another lane or the other slicer, first at %lld",
          test, static_cast<unsigned long long>(watch.foreign_changes),
          static_cast<long long>(watch.first_foreign));
  if (!request.check_result) return outcome;

  h.check(PK_EYE_RESULT(outcome.eye_status) == PK_EYE_RESULT_COMPLETE,
          "%s: EYE_STATUS 0x%x, RESULT %u, expected complete", test, outcome.eye_status,
          PK_EYE_RESULT(outcome.eye_status));
  h.check(PK_EYE_LANE(outcome.eye_status) == static_cast<uint32_t>(request.lane) &&
              ((outcome.eye_status & PK_EYE_LOWER) != 0) == request.lower,
          "%s: EYE_STATUS 0x%x, lane %d %s eye requested", test, outcome.eye_status, request.lane,
          eye);
  int want = kPoints * bursts_of(request.bursts);
  h.check(outcome.rdtr == want, "%s: %d RDTR in the scan window, expected %d points x %d bursts",
          test, outcome.rdtr, kPoints, bursts_of(request.bursts));
  h.check(static_cast<int>(watch.pi_seen.size()) == kPhases &&
              static_cast<int>(watch.code_seen.size()) == kCodes,
          "%s: scanned lane %d showed %zu RX PI codes and %zu %s codes, expected 64 and 128", test,
          request.lane, watch.pi_seen.size(), watch.code_seen.size(), eye);
  return outcome;
}

// REF spacing on the DRAM port inside a window
void check_refresh(Harness& h, int64_t from, int64_t to, const char* test) {
  std::vector<int64_t> refs;
  for (int64_t clock : h.dram().refresh_clocks()) {
    if (clock >= from && clock <= to) refs.push_back(clock);
  }
  int64_t worst = 0;
  int64_t last  = from;
  for (int64_t clock : refs) {
    worst = std::max(worst, clock - last);
    last  = clock;
  }
  h.note("%s: %zu REF in the window, largest interval %lld", test, refs.size(),
         static_cast<long long>(worst));
  h.check(worst <= h.timing().trefi, "%s: REF interval %lld in the window, tREFI %d", test,
          static_cast<long long>(worst), h.timing().trefi);
}

void check_no_errors_counted(Harness& h, const char* test) {
  Apb& apb = h.apb();
  for (uint16_t reg : {PK_REG_CRC_RD0, PK_REG_CRC_RD1, PK_REG_CRC_WR0, PK_REG_CRC_WR1}) {
    uint32_t value = apb.rd(reg);
    h.check(value == 0, "%s: CRC counter 0x%03x reads %u, expected 0", test, reg, value);
  }
  for (int lane = 0; lane < kRxLanes; ++lane) {
    uint32_t value = apb.lane_rd(lane, PK_LN_ILLEGAL);
    h.check(value == 0, "%s: lane %d ILLEGAL reads %u, expected 0", test, lane, value);
  }
}

// ============================================================================
// eye_scan
// ============================================================================
// Upper and then lower eye of one lane after training, under 70% traffic.
int test_eye_scan(const TestArgs& args) {
  const char* test = "eye_scan";
  Harness     h(eye_config(args));
  EyeWatch    watch(h);
  if (!train_from_reset(h, test)) return h.errors();
  Apb&        apb  = h.apb();
  Controller& ctrl = h.ctrl();
  apb.wr(PK_REG_IRQ_ENABLE, PK_IRQ_EYE_DONE);
  int lane = static_cast<int>((args.seed * 7 + 3) % kRxLanes);

  ctrl.config().traffic = true;
  h.run(3000);
  uint64_t reads_before = ctrl.reads_checked();

  for (bool lower : {false, true}) {
    Settings    settings = read_settings(h);
    ScanRequest request;
    request.lane   = lane;
    request.lower  = lower;
    request.bursts = 15;
    ScanOutcome outcome = run_scan(h, watch, request, test);
    if (!outcome.ended) break;
    const EyeWatch::Window& window = watch.windows[static_cast<size_t>(outcome.window)];
    check_refresh(h, window.grant, window.fall, test);
    h.check(h.irq(), "%s: irq low with EYE_DONE raised and enabled", test);
    check_settings_kept(h, settings, test, "after the scan");

    // The RAM is read with traffic running again
    EyeMap map = read_ram(h);
    check_scan(h, map, model_scan(h, lane, lower, request.bursts, settings.live_rx[lane]), test);
    h.run(2000);
  }

  ctrl.config().traffic = false;
  h.check(ctrl.drain(), "%s: controller reads not all returned", test);
  uint64_t reads = ctrl.reads_checked() - reads_before;
  h.note("%s: %llu reads checked across the scans, %llu RD and %llu WR in all", test,
         static_cast<unsigned long long>(reads), static_cast<unsigned long long>(ctrl.reads()),
         static_cast<unsigned long long>(ctrl.writes()));
  h.check(reads > 1000, "%s: only %llu reads checked across the scans", test,
          static_cast<unsigned long long>(reads));
  check_no_errors_counted(h, test);
  h.finish();
  return h.errors();
}

// ============================================================================
// eye_scan_abort
// ============================================================================
// Points that differ from the previous RAM contents must belong to the
// aborted scan, and no more of them than its RDTR count allows.
void check_partial_ram(Harness& h, const EyeMap& old_map, const EyeMap& map,
                       const ScanModel& model, int rdtr, const char* test) {
  int changed = 0, wrong = 0, first_wrong = -1;
  for (int index = 0; index < kPoints; ++index) {
    if (map[static_cast<size_t>(index)] == old_map[static_cast<size_t>(index)]) continue;
    ++changed;
    double expected = model.expected[static_cast<size_t>(index)];
    int    count    = map[static_cast<size_t>(index)];
    bool   ok       = !(expected < kCleanBelow && count != 0) &&
                !(expected > kFailAbove && count == 0);
    if (!ok && wrong++ == 0) first_wrong = index;
  }
  int scanned = rdtr / model.bursts;
  h.note("%s: aborted scan issued %d RDTR, %d points differ from the previous scan", test, rdtr,
         changed);
  h.check(changed > 0, "%s: aborted scan changed no point of the RAM after %d RDTR", test, rdtr);
  h.check(changed <= scanned + 1,
          "%s: %d points changed by an aborted scan that issued %d RDTR at %d per point", test,
          changed, rdtr, model.bursts);
  h.check(changed < kPoints / 2, "%s: %d points changed by an aborted scan", test, changed);
  if (wrong) {
    h.fail("%s: %d changed points disagree with the aborted scan's model, first phase index %d "
           "code %d reads %d, expected %.2g",
           test, wrong, first_wrong / kCodes, first_wrong % kCodes,
           map[static_cast<size_t>(first_wrong)],
           model.expected[static_cast<size_t>(first_wrong)]);
  }
}

// The request falls within 128 clocks of the abort, or later only while
// tRFC has not elapsed since the slice's last REF.
void check_abort_fall(Harness& h, const EyeWatch::Window& window, int64_t abort_clock,
                      const char* test, const char* cause) {
  int64_t last_ref = -1000000;
  for (int64_t clock : h.dram().refresh_clocks()) {
    if (clock <= window.fall) last_ref = clock;
  }
  int64_t bound = std::max<int64_t>(abort_clock + 128, last_ref + h.timing().trfc + 2);
  h.note("%s: %s at %lld, request fell at %lld (%lld clocks), last REF %lld", test, cause,
         static_cast<long long>(abort_clock), static_cast<long long>(window.fall),
         static_cast<long long>(window.fall - abort_clock), static_cast<long long>(last_ref));
  h.check(window.fall <= bound, "%s: request fell %lld clocks after the %s, at most %lld",
          test, static_cast<long long>(window.fall - abort_clock), cause,
          static_cast<long long>(bound - abort_clock));
}

int test_eye_scan_abort(const TestArgs& args) {
  const char* test = "eye_scan_abort";
  Harness     h(eye_config(args));
  EyeWatch    watch(h);
  if (!train_from_reset(h, test)) return h.errors();
  Apb&        apb  = h.apb();
  Controller& ctrl = h.ctrl();
  apb.wr(PK_REG_IRQ_ENABLE, PK_IRQ_EYE_DONE | PK_IRQ_TRAIN_DONE);
  int lane = static_cast<int>((args.seed * 5 + 1) % kDqLanes);
  ctrl.config().traffic = true;
  h.run(2000);

  // Complete lower-eye scan, BURSTS 0 read as 1
  Settings    settings = read_settings(h);
  ScanRequest lower;
  lower.lane   = lane;
  lower.lower  = true;
  lower.bursts = 0;
  ScanOutcome first = run_scan(h, watch, lower, test);
  if (!first.ended) return h.errors();
  EyeMap old_map = read_ram(h);
  check_scan(h, old_map, model_scan(h, lane, true, 0, settings.live_rx[lane]), test);

  // Upper-eye scan aborted by software
  settings = read_settings(h);
  ScanRequest upper;
  upper.lane         = lane;
  upper.bursts       = 1;
  upper.check_result = false;
  upper.act_after    = 40000;
  upper.act          = [&] { apb.wr(PK_REG_CTRL, PK_CTRL_EYE_ABORT); };
  ScanOutcome aborted = run_scan(h, watch, upper, test);
  if (!aborted.ended) return h.errors();
  const EyeWatch::Window& window = watch.windows[static_cast<size_t>(aborted.window)];
  h.check(aborted.act_clock >= 0, "%s: scan ended before EYE_ABORT was written", test);
  check_abort_fall(h, window, aborted.act_clock, test, "EYE_ABORT");
  h.check(PK_EYE_RESULT(aborted.eye_status) == PK_EYE_RESULT_ABORTED,
          "%s: EYE_STATUS 0x%x after EYE_ABORT, RESULT %u, expected aborted", test,
          aborted.eye_status, PK_EYE_RESULT(aborted.eye_status));
  check_settings_kept(h, settings, test, "after EYE_ABORT");
  EyeMap map = read_ram(h);
  check_partial_ram(h, old_map, map, model_scan(h, lane, false, 1, settings.live_rx[lane]),
                    aborted.rdtr, test);

  // Upper-eye scan aborted by a monitor alarm. A lane alarm level of 0 is met
  // by every count, so the alarm rises at once. The retrain grant is held off
  // long enough to read the settings the scan left.
  apb.wr(PK_REG_PHYUPD, PK_PHYUPD(3000, 64, 4));
  ctrl.config().resp_timeout = 3000;
  ctrl.config().grant        = Grant::Late;
  ctrl.config().grant_delay  = 1500;
  apb.wr(PK_REG_IRQ_ENABLE, PK_IRQ_EYE_DONE | PK_IRQ_TRAIN_DONE | PK_IRQ_ALARM);
  settings = read_settings(h);
  upper.act_after = 30000;
  upper.act       = [&] { apb.wr(PK_REG_LANE_ALARM, 0); };
  size_t      from   = watch.windows.size();
  ScanOutcome alarm  = run_scan(h, watch, upper, test);
  if (!alarm.ended) return h.errors();
  const EyeWatch::Window& alarmed = watch.windows[static_cast<size_t>(alarm.window)];
  h.check(alarm.act_clock >= 0, "%s: scan ended before the alarm level was written", test);
  check_abort_fall(h, alarmed, alarm.act_clock, test, "alarm level write");
  h.check(PK_EYE_RESULT(alarm.eye_status) == PK_EYE_RESULT_ABORTED,
          "%s: EYE_STATUS 0x%x after the alarm, RESULT %u, expected aborted", test,
          alarm.eye_status, PK_EYE_RESULT(alarm.eye_status));
  bool retrain = h.run_until([&] { return watch.find(kTypeRetrain, from) >= 0; }, 1200);
  h.check(retrain, "%s: no retrain request within 1,200 clocks of the alarm", test);
  if (retrain) {
    int index = watch.find(kTypeRetrain, from);
    h.check(index > alarm.window, "%s: retrain requested before the scan request fell", test);
    check_settings_kept(h, settings, test, "after the alarm abort");
  }
  h.check(apb.rd(PK_REG_IRQ_STATUS) & PK_IRQ_ALARM, "%s: ALARM interrupt not raised", test);
  bool granted = retrain && h.run_until(
                                [&] {
                                  return watch.windows[static_cast<size_t>(
                                                           watch.find(kTypeRetrain, from))]
                                      .granted();
                                },
                                4000);
  h.check(granted, "%s: retrain request not granted", test);
  apb.wr(PK_REG_LANE_ALARM, 64);
  ctrl.config().grant = Grant::Prompt;
  h.set_watchdog(500000);
  bool retrained = granted && h.run_until(
                                  [&] {
                                    return watch.windows[static_cast<size_t>(
                                                             watch.find(kTypeRetrain, from))]
                                        .done();
                                  },
                                  420000);
  h.check(retrained, "%s: retrain after the alarm not finished", test);
  h.read_latency();
  h.check(apb.rd(PK_REG_IRQ_STATUS) & PK_IRQ_TRAIN_DONE, "%s: no TRAIN_DONE after the retrain",
          test);
  h.run(2000);

  // A later scan works
  settings = read_settings(h);
  upper.check_result = true;
  upper.bursts       = 15;
  upper.act          = nullptr;
  ScanOutcome later  = run_scan(h, watch, upper, test);
  if (later.ended) {
    check_settings_kept(h, settings, test, "after the later scan");
    check_scan(h, read_ram(h), model_scan(h, lane, false, 15, settings.live_rx[lane]), test);
  }

  ctrl.config().traffic = false;
  h.check(ctrl.drain(), "%s: controller reads not all returned", test);
  h.finish();
  return h.errors();
}

// ============================================================================
// eye_scan_denied
// ============================================================================
// The controller never grants the scan window, then an abort while the
// request waits ends the next granted window without a scan.
int test_eye_scan_denied(const TestArgs& args) {
  const char* test = "eye_scan_denied";
  Harness     h(eye_config(args));
  EyeWatch    watch(h);
  if (!train_from_reset(h, test)) return h.errors();
  Apb&        apb  = h.apb();
  Controller& ctrl = h.ctrl();
  const int   kTimeout = 256, kBackoff = 1024, kAck = 4;
  apb.wr(PK_REG_IRQ_ENABLE, PK_IRQ_EYE_DONE | PK_IRQ_UPD_TIMEOUT);
  int lane = static_cast<int>((args.seed * 3 + 5) % kRxLanes);

  ctrl.config().traffic = true;
  ctrl.config().grant   = Grant::Deny;
  h.run(2000);
  EyeMap   old_map  = read_ram(h);
  Settings settings = read_settings(h);
  AfeCodes codes    = h.codes();
  apb.wr(PK_REG_EYE_CFG, eye_cfg(lane, false, 1));
  apb.wr(PK_REG_IRQ_STATUS, 0xFFFFFFFFu);
  size_t  first = watch.windows.size();
  int64_t start = static_cast<int64_t>(h.now());
  apb.wr(PK_REG_CTRL, PK_CTRL_EYE_START);
  uint32_t accepted = apb.rd(PK_REG_EYE_STATUS);
  h.note("%s: EYE_STATUS 0x%x right after EYE_START", test, accepted);
  h.check(accepted & PK_EYE_PENDING, "%s: EYE_STATUS 0x%x after EYE_START, PENDING clear", test,
          accepted);

  // Three withdrawals, PENDING set while each request waits
  for (int round = 0; round < 3; ++round) {
    size_t index  = first + static_cast<size_t>(round);
    bool   raised = h.run_until([&] { return watch.windows.size() > index; },
                                static_cast<uint64_t>(kBackoff + 400));
    if (!h.check(raised, "%s: request %d not raised", test, round)) break;
    h.run(100);
    uint32_t waiting = apb.rd(PK_REG_EYE_STATUS);
    h.check((waiting & PK_EYE_PENDING) && h.phyupd_req(),
            "%s: EYE_STATUS 0x%x while request %d waits for its grant, PENDING clear", test,
            waiting, round);
    bool ended = h.run_until([&] { return watch.windows[index].done(); },
                             static_cast<uint64_t>(kTimeout + 400));
    if (!h.check(ended, "%s: request %d not withdrawn", test, round)) break;
    const EyeWatch::Window& window = watch.windows[index];
    int duration = static_cast<int>(window.fall - window.rise);
    h.note("%s: request %d type %d from %lld withdrawn at %lld, high %d clocks", test, round,
           window.type, static_cast<long long>(window.rise), static_cast<long long>(window.fall),
           duration);
    h.check(window.type == kTypeEye && !window.granted(), "%s: request %d type %d granted %d",
            test, round, window.type, window.granted());
    h.check(duration == kTimeout || duration == kTimeout + 1,
            "%s: request %d high %d clocks, RESP_TIMEOUT %d", test, round, duration, kTimeout);
    h.check(h.codes() == codes, "%s: AFE codes changed by withdrawn request %d", test, round);
    if (round > 0) {
      int gap = static_cast<int>(window.rise - watch.windows[index - 1].fall);
      h.check(gap >= kAck + kBackoff - 1 && gap <= kAck + kBackoff + 2,
              "%s: retry %d rose %d clocks after the withdrawal, ACK_LATENCY + BACKOFF = %d", test,
              round, gap, kAck + kBackoff);
    }
    h.run(4);
    uint32_t irq    = apb.rd(PK_REG_IRQ_STATUS);
    uint32_t status = apb.rd(PK_REG_EYE_STATUS);
    uint32_t busy   = apb.rd(PK_REG_STATUS);
    h.check(irq & PK_IRQ_UPD_TIMEOUT, "%s: UPD_TIMEOUT not raised by withdrawal %d (0x%03x)",
            test, round, irq);
    h.check(!(irq & PK_IRQ_EYE_DONE), "%s: EYE_DONE raised while the request waits (0x%03x)",
            test, irq);
    h.check(h.irq(), "%s: irq low with UPD_TIMEOUT enabled", test);
    h.check((status & PK_EYE_PENDING) && PK_EYE_RESULT(status) == PK_EYE_RESULT_NONE,
            "%s: EYE_STATUS 0x%x while denied, expected PENDING and no result", test, status);
    h.check(!(busy & PK_STATUS_EYE_BUSY), "%s: STATUS 0x%x, EYE_BUSY while denied", test, busy);
    apb.wr(PK_REG_IRQ_STATUS, PK_IRQ_UPD_TIMEOUT);

    // A second EYE_START while pending is ignored
    if (round == 1) {
      apb.wr(PK_REG_CTRL, PK_CTRL_EYE_START);
      uint32_t again = apb.rd(PK_REG_EYE_STATUS);
      h.check(again == status, "%s: EYE_STATUS 0x%x after a second EYE_START, was 0x%x", test,
              again, status);
    }
  }
  h.check(rdtr_between(h, start, static_cast<int64_t>(h.now())) == 0,
          "%s: RDTR issued while the scan was denied", test);

  // Abort while waiting, then a grant: the window ends without a scan
  h.run_until([&] { return !watch.active(); }, 2000);
  apb.wr(PK_REG_CTRL, PK_CTRL_EYE_ABORT);
  apb.wr(PK_REG_IRQ_STATUS, 0xFFFFFFFFu);
  ctrl.config().grant = Grant::Prompt;
  size_t next         = watch.windows.size();
  bool   raised       = h.run_until(
      [&] { return watch.windows.size() > next && watch.windows[next].done(); },
      static_cast<uint64_t>(kBackoff + kTimeout + 20000));
  if (h.check(raised, "%s: no request after EYE_ABORT while waiting", test)) {
    const EyeWatch::Window& window = watch.windows[next];
    h.note("%s: request after the abort, type %d, rise %lld, grant %lld, fall %lld", test,
           window.type, static_cast<long long>(window.rise), static_cast<long long>(window.grant),
           static_cast<long long>(window.fall));
    h.check(window.type == kTypeEye && window.granted(),
            "%s: request after the abort type %d granted %d", test, window.type,
            window.granted());
    h.check(window.fall - window.grant <= 128 + h.timing().trfc,
            "%s: aborted window held %lld clocks after its grant", test,
            static_cast<long long>(window.fall - window.grant));
    h.check(rdtr_between(h, window.rise, window.fall + h.timing().cmd_delay) == 0,
            "%s: RDTR issued in the aborted window", test);
  }
  h.run(8);
  uint32_t status = apb.rd(PK_REG_EYE_STATUS);
  uint32_t irq    = apb.rd(PK_REG_IRQ_STATUS);
  h.check(PK_EYE_RESULT(status) == PK_EYE_RESULT_ABORTED && !(status & PK_EYE_PENDING),
          "%s: EYE_STATUS 0x%x after the aborted window, expected aborted", test, status);
  h.check(irq & PK_IRQ_EYE_DONE, "%s: EYE_DONE not raised by the abort (0x%03x)", test, irq);
  h.check(h.codes() == codes, "%s: AFE codes changed by the denied and aborted scan", test);
  check_settings_kept(h, settings, test, "after the denied scan");
  EyeMap map = read_ram(h);
  h.check(map == old_map, "%s: RAM changed by a scan that never ran", test);

  // A later scan works. Its EYE_CFG is rewritten while the request is denied
  // and applies at the grant.
  int other = (lane + 5) % kRxLanes;
  ctrl.config().grant = Grant::Deny;
  h.run_until([&] { return !watch.active(); }, 2000);
  apb.wr(PK_REG_EYE_CFG, eye_cfg(lane, false, 1));
  apb.wr(PK_REG_IRQ_STATUS, 0xFFFFFFFFu);
  size_t waiting = watch.windows.size();
  apb.wr(PK_REG_CTRL, PK_CTRL_EYE_START);
  bool requested = h.run_until([&] { return watch.find(kTypeEye, waiting) >= 0; }, 4000);
  h.check(requested, "%s: no request for the later scan", test);
  apb.wr(PK_REG_EYE_CFG, eye_cfg(other, true, 15));
  ctrl.config().grant = Grant::Prompt;
  ScanRequest request;
  request.lane         = other;
  request.lower        = true;
  request.bursts       = 15;
  request.start        = false;
  request.first_window = waiting;
  ScanOutcome outcome  = requested ? run_scan(h, watch, request, test) : ScanOutcome();
  if (outcome.ended) {
    check_settings_kept(h, settings, test, "after the later scan");
    check_scan(h, read_ram(h), model_scan(h, other, true, 15, settings.live_rx[other]), test);
  }
  ctrl.config().traffic = false;
  h.check(ctrl.drain(), "%s: controller reads not all returned", test);
  h.finish();
  return h.errors();
}

// ============================================================================
// eye_scan_dead_lane
// ============================================================================
// A refused EYE_START: no request, RESULT refused, EYE_DONE, RAM unchanged.
void check_refused(Harness& h, EyeWatch& watch, uint32_t cfg, const EyeMap* old_map,
                   const char* test, const char* what, bool training = false) {
  Apb& apb = h.apb();
  apb.wr(PK_REG_IRQ_STATUS, 0xFFFFFFFFu);
  apb.wr(PK_REG_EYE_CFG, cfg);
  size_t  first = watch.windows.size();
  int64_t start = static_cast<int64_t>(h.now());
  apb.wr(PK_REG_CTRL, PK_CTRL_EYE_START);
  h.run(20);
  uint32_t status = apb.rd(PK_REG_EYE_STATUS);
  uint32_t irq    = apb.rd(PK_REG_IRQ_STATUS);
  h.note("%s: %s, EYE_STATUS 0x%x, IRQ_STATUS 0x%03x", test, what, status, irq);
  h.check(PK_EYE_RESULT(status) == PK_EYE_RESULT_REFUSED && !(status & PK_EYE_PENDING),
          "%s: %s, EYE_STATUS 0x%x, expected refused and not pending", test, what, status);
  h.check(irq & PK_IRQ_EYE_DONE, "%s: %s, EYE_DONE not raised (0x%03x)", test, what, irq);
  h.run(5000);
  h.check(watch.find(kTypeEye, first) < 0, "%s: %s raised an eye-scan request", test, what);
  if (!training) {
    h.check(rdtr_between(h, start, static_cast<int64_t>(h.now())) == 0, "%s: %s issued RDTR",
            test, what);
  }
  if (old_map) {
    EyeMap map = read_ram(h);
    h.check(map == *old_map, "%s: %s changed the RAM", test, what);
  }
}

int test_eye_scan_dead_lane(const TestArgs& args) {
  const char* test = "eye_scan_dead_lane";
  Harness     h(eye_config(args));
  EyeWatch    watch(h);
  int         dead = static_cast<int>((args.seed * 3) % kDqLanes);
  h.channel().set_closed(dead, true);
  if (!train_from_reset(h, test)) return h.errors();
  h.set_eye_mask(1u << dead);
  Apb& apb = h.apb();
  apb.wr(PK_REG_IRQ_ENABLE, PK_IRQ_EYE_DONE);
  uint32_t dead_mask = apb.rd(PK_REG_LANE_DEAD);
  h.check(dead_mask == (1u << dead), "%s: LANE_DEAD 0x%05x with lane %d closed", test, dead_mask,
          dead);

  EyeMap   old_map  = read_ram(h);
  Settings settings = read_settings(h);
  AfeCodes codes    = h.codes();
  check_refused(h, watch, eye_cfg(dead, false, 1), &old_map, test, "scan of the dead lane");
  check_refused(h, watch, eye_cfg(dead, true, 4), nullptr, test, "lower-eye scan of the dead lane");
  check_refused(h, watch, eye_cfg(20, false, 1), &old_map, test, "scan of lane 20");

  // A request for a live lane whose EYE_CFG names the dead lane at the grant
  Controller& ctrl = h.ctrl();
  int         live = (dead + 4) % kRxLanes;
  ctrl.config().grant = Grant::Deny;
  apb.wr(PK_REG_EYE_CFG, eye_cfg(live, false, 1));
  apb.wr(PK_REG_IRQ_STATUS, 0xFFFFFFFFu);
  size_t waiting = watch.windows.size();
  apb.wr(PK_REG_CTRL, PK_CTRL_EYE_START);
  bool requested = h.run_until([&] { return watch.find(kTypeEye, waiting) >= 0; }, 4000);
  if (h.check(requested, "%s: no request for lane %d", test, live)) {
    apb.wr(PK_REG_EYE_CFG, eye_cfg(dead, false, 1));
    ctrl.config().grant = Grant::Prompt;
    bool ended = h.run_until(
        [&] {
          for (size_t i = waiting; i < watch.windows.size(); ++i) {
            if (watch.windows[i].granted() && watch.windows[i].done()) return true;
          }
          return false;
        },
        6000);
    if (h.check(ended, "%s: request rewritten to the dead lane not granted and ended", test)) {
      const EyeWatch::Window& window = watch.windows.back();
      h.note("%s: request rewritten to the dead lane, grant %lld, fall %lld", test,
             static_cast<long long>(window.grant), static_cast<long long>(window.fall));
      h.check(window.fall - window.grant <= 128 + h.timing().trfc,
              "%s: refused window held %lld clocks after its grant", test,
              static_cast<long long>(window.fall - window.grant));
      h.check(rdtr_between(h, window.rise, window.fall + h.timing().cmd_delay) == 0,
              "%s: RDTR issued in the window refused at the grant", test);
    }
    h.run(8);
    uint32_t status = apb.rd(PK_REG_EYE_STATUS);
    uint32_t irq    = apb.rd(PK_REG_IRQ_STATUS);
    h.check(PK_EYE_RESULT(status) == PK_EYE_RESULT_REFUSED && !(status & PK_EYE_PENDING),
            "%s: EYE_STATUS 0x%x after a grant for the dead lane, expected refused", test,
            status);
    h.check(irq & PK_IRQ_EYE_DONE, "%s: EYE_DONE not raised by the refusal at the grant", test);
    EyeMap map = read_ram(h);
    h.check(map == old_map, "%s: RAM changed by the scan refused at the grant", test);
  }
  h.check(h.codes() == codes, "%s: AFE codes changed by refused scans", test);
  check_settings_kept(h, settings, test, "after refused scans");
  h.finish();
  return h.errors();
}

// ============================================================================
// eye_scan_training
// ============================================================================
// EYE_START during the initial training is refused. During a retrain it
// waits and is raised once the retrain has ended.
int test_eye_scan_training(const TestArgs& args) {
  const char* test = "eye_scan_training";
  Harness     h(eye_config(args));
  EyeWatch    watch(h);
  Apb&        apb  = h.apb();
  Controller& ctrl = h.ctrl();
  int         lane = static_cast<int>((args.seed * 11 + 2) % kRxLanes);

  h.reset();
  h.program_timing();
  h.disable_tracking();
  apb.wr(PK_REG_IRQ_ENABLE, PK_IRQ_EYE_DONE | PK_IRQ_TRAIN_DONE);
  h.set_watchdog(600000);
  apb.wr(PK_REG_CTRL, PK_CTRL_TRAIN_START);
  h.run(3000);
  uint32_t training = apb.rd(PK_REG_STATUS);
  h.check((training & PK_STATUS_TRAINING) && !h.init_complete(),
          "%s: STATUS 0x%x, training not running 3,000 clocks after TRAIN_START", test, training);
  check_refused(h, watch, eye_cfg(lane, false, 1), nullptr, test,
                "scan during the initial training", true);
  bool done = h.run_until([&] { return h.init_complete(); }, 420000);
  if (!h.check(done, "%s: training not complete", test)) return h.errors();
  h.read_latency();
  h.check(watch.find(kTypeEye, 0) < 0, "%s: eye-scan request during the initial training", test);
  h.check(apb.rd(PK_REG_LANE_PASS) == kAllLanes, "%s: LANE_PASS 0x%05x after training", test,
          apb.rd(PK_REG_LANE_PASS));

  // Retrain running, then EYE_START
  ctrl.config().traffic = true;
  h.run(2000);
  size_t from = watch.windows.size();
  apb.wr(PK_REG_CTRL, PK_CTRL_TRAIN_START);
  bool granted = h.run_until(
      [&] {
        int index = watch.find(kTypeRetrain, from);
        return index >= 0 && watch.windows[static_cast<size_t>(index)].granted();
      },
      5000);
  if (!h.check(granted, "%s: retrain not requested and granted", test)) return h.errors();
  size_t retrain = static_cast<size_t>(watch.find(kTypeRetrain, from));

  // Later grants come late, so the settings can be read before the scan
  apb.wr(PK_REG_PHYUPD, PK_PHYUPD(3000, 64, 4));
  ctrl.config().resp_timeout = 3000;
  ctrl.config().grant        = Grant::Late;
  ctrl.config().grant_delay  = 1500;
  h.run(1000);
  h.check(!watch.windows[retrain].done(), "%s: retrain ended within 1,000 clocks", test);
  apb.wr(PK_REG_EYE_CFG, eye_cfg(lane, false, 15));
  apb.wr(PK_REG_IRQ_STATUS, 0xFFFFFFFFu);
  apb.wr(PK_REG_CTRL, PK_CTRL_EYE_START);
  uint32_t status = apb.rd(PK_REG_EYE_STATUS);
  h.note("%s: EYE_START during the retrain, EYE_STATUS 0x%x", test, status);
  h.check((status & PK_EYE_PENDING) && PK_EYE_RESULT(status) == PK_EYE_RESULT_REFUSED,
          "%s: EYE_STATUS 0x%x after EYE_START during a retrain, expected pending with the "
          "refused result kept",
          test, status);
  h.set_watchdog(1000000);
  bool ended = h.run_until([&] { return watch.windows[retrain].done(); }, 420000);
  if (!h.check(ended, "%s: retrain not finished", test)) return h.errors();
  h.read_latency();
  h.check(watch.find(kTypeEye, from) > static_cast<int>(retrain) ||
              watch.find(kTypeEye, from) < 0,
          "%s: eye-scan request raised while the retrain ran", test);

  // The waiting request rises after the retrain and scans
  Settings settings = read_settings(h);
  AfeCodes codes    = h.codes();
  bool     raised   = h.run_until([&] { return watch.find(kTypeEye, from) >= 0; }, 20000);
  if (!h.check(raised, "%s: no eye-scan request within 20,000 clocks of the retrain's end", test)) {
    return h.errors();
  }
  size_t scan = static_cast<size_t>(watch.find(kTypeEye, from));
  h.note("%s: retrain window %lld..%lld, eye-scan request at %lld", test,
         static_cast<long long>(watch.windows[retrain].rise),
         static_cast<long long>(watch.windows[retrain].fall),
         static_cast<long long>(watch.windows[scan].rise));
  watch.arm(lane, false, codes);
  bool finished = h.run_until([&] { return watch.windows[scan].done(); }, scan_limit(h, 15));
  if (!h.check(finished, "%s: eye scan after the retrain not finished", test)) return h.errors();
  h.run(8);
  status = apb.rd(PK_REG_EYE_STATUS);
  h.check(PK_EYE_RESULT(status) == PK_EYE_RESULT_COMPLETE && PK_EYE_LANE(status) ==
                                                                 static_cast<uint32_t>(lane),
          "%s: EYE_STATUS 0x%x after the waiting scan, expected complete on lane %d", test, status,
          lane);
  h.check(apb.rd(PK_REG_IRQ_STATUS) & PK_IRQ_EYE_DONE, "%s: EYE_DONE not raised", test);
  h.check(watch.foreign_changes == 0, "%s: the scan moved another lane or the other slicer", test);
  h.check(h.codes() == codes, "%s: AFE codes after the scan differ from before", test);
  check_settings_kept(h, settings, test, "after the scan");
  check_scan(h, read_ram(h), model_scan(h, lane, false, 15, settings.live_rx[lane]), test);
  ctrl.config().traffic = false;
  h.check(ctrl.drain(), "%s: controller reads not all returned", test);
  h.finish();
  return h.errors();
}

// ============================================================================
// aggressor_victim
// ============================================================================
// Follows the DRAM command port with generators of its own and checks every
// RDTR burst's source per lane: own PRBS on victims, aggressor PRBS elsewhere.
class PatternWatch {
 public:
  PatternWatch(Harness& h, uint32_t victims) : h_(h), victims_(victims) {
    for (TernaryPrbs& prbs : lanes_) prbs.load_seed(0);
    aggressor_.load_seed(0);
    h.dram().on_read = [this](const DramReadRecord& record) {
      if (record.op == kOpRdtr) rdtr(record);
      if (inject) inject(record);
    };
  }

  uint64_t prbs_bursts = 0, fifo_bursts = 0, fixed_bursts = 0;
  std::function<void(const DramReadRecord&)> inject;

  // Bursts with a lane off its expected source, by pattern mode
  void report(const char* test) {
    static const char* modes[] = {"PRBS", "FIFO", "fixed-pattern"};
    for (int mode = 0; mode < 3; ++mode) {
      const Mismatch& bad = mismatch_[mode];
      if (bad.bursts == 0) continue;
      h_.fail("%s: %llu %s RDTR with a lane off its source, first at DRAM clock %lld lane %d "
              "(%s, source register 0x%02x)",
              test, static_cast<unsigned long long>(bad.bursts), modes[mode],
              static_cast<long long>(bad.clock), bad.lane, bad.victim ? "victim" : "aggressor",
              bad.source);
    }
  }

 private:
  void follow(size_t upto) {
    const std::vector<DramCommand>& log = h_.dram().commands();
    for (; seen_ < upto; ++seen_) {
      const DramCommand& command = log[seen_];
      if (command.op == kOpMrw) {
        int      address = static_cast<int>((command.addr >> 16) & 0xFF);
        uint16_t data    = static_cast<uint16_t>(command.addr & 0xFFFF);
        if (address == kMrAggSeed) aggressor_.load_seed(data);
        if (address >= kMrSeed0 && address < kMrSeed0 + kRxLanes) {
          lanes_[address - kMrSeed0].load_seed(data);
        }
        if (address == kMrTrain) fifo_ = data & 1;
        if (address >= kMrSource0 && address < kMrSource0 + kRxLanes) {
          source_[address - kMrSource0] = data;
        }
      } else if (command.op == kOpRdtr) {
        for (int lane = 0; lane < kRxLanes; ++lane) lanes_[lane].advance40(own_[lane].data());
        aggressor_.advance40(aggressor_trits_.data());
      }
    }
  }

  void rdtr(const DramReadRecord& record) {
    follow(h_.dram().commands().size());
    bool fixed = false;
    for (int lane = 0; lane < kDqLanes; ++lane) fixed |= (source_[lane] & 3) >= 2;
    int first = 0, mode = 0;
    if (fixed && !fifo_) {
      ++fixed_bursts;
      for (int lane = 0; lane < kRxLanes; ++lane) {
        if ((source_[lane] & 3) == 2) continue;
        Mismatch& first_bad = mismatch_[2];
        if (first_bad.bursts++ == 0) {
          first_bad.clock  = record.clock;
          first_bad.lane   = lane;
          first_bad.victim = (victims_ >> lane) & 1u;
          first_bad.source = source_[lane];
        }
        break;
      }
      return;
    }
    if (fifo_) {
      ++fifo_bursts;
      first = kDqLanes;
      mode  = 1;
    } else {
      ++prbs_bursts;
    }
    bool counted = false;
    for (int lane = first; lane < kRxLanes; ++lane) {
      bool victim = (victims_ >> lane) & 1u;
      bool bad    = false;
      for (int j = 0; j < kSyms; ++j) {
        uint8_t trit = victim ? own_[lane][static_cast<size_t>(j)]
                              : aggressor_trits_[static_cast<size_t>(j)];
        bad |= record.symbols[lane][static_cast<size_t>(j)] != level_code(trit_level(trit));
      }
      if (!bad || counted) continue;
      counted          = true;
      Mismatch& first_bad = mismatch_[mode];
      if (first_bad.bursts++ == 0) {
        first_bad.clock  = record.clock;
        first_bad.lane   = lane;
        first_bad.victim = victim;
        first_bad.source = source_[lane];
      }
    }
  }

  struct Mismatch {
    uint64_t bursts = 0;
    int64_t  clock  = -1;
    int      lane   = -1;
    bool     victim = false;
    uint16_t source = 0;
  };
  std::array<Mismatch, 3> mismatch_{};

  Harness&                          h_;
  uint32_t                          victims_;
  size_t                            seen_ = 0;
  bool                              fifo_ = false;
  std::array<uint16_t, kRxLanes>    source_{};
  std::array<TernaryPrbs, kRxLanes> lanes_;
  TernaryPrbs                       aggressor_;
  std::array<std::array<uint8_t, kSyms>, kRxLanes> own_{};
  std::array<uint8_t, kSyms>                       aggressor_trits_{};
};

// Scan with symbol errors forced on chosen lanes of every RDTR burst. Points
// well inside the eye read exactly the forced count of the scanned lane.
void check_forced(Harness& h, const EyeMap& map, const ScanModel& model, int forced,
                  const char* test) {
  int inside = 0, wrong = 0, first = -1;
  for (int index = 0; index < kPoints; ++index) {
    if (model.expected[static_cast<size_t>(index)] >= kCleanBelow) continue;
    ++inside;
    int want = std::min(255, forced * model.bursts);
    if (map[static_cast<size_t>(index)] != want && wrong++ == 0) first = index;
  }
  h.note("%s: lane %d %s eye with %d forced errors a burst, %d points well inside the eye, %d "
         "wrong",
         test, model.lane, model.lower ? "lower" : "upper", forced, inside, wrong);
  h.check(inside > 200, "%s: only %d points well inside the eye", test, inside);
  if (wrong) {
    h.fail("%s: %d points well inside the eye do not read the forced count %d, first phase index "
           "%d code %d reads %d",
           test, wrong, forced * model.bursts, first / kCodes, first % kCodes,
           map[static_cast<size_t>(first)]);
  }
}

int test_aggressor_victim(const TestArgs& args) {
  const char* test = "aggressor_victim";
  Harness     h(eye_config(args));
  EyeWatch    watch(h);
  Apb&        apb    = h.apb();
  int         victim = static_cast<int>((args.seed * 5 + 2) % kDqLanes);
  int         edc    = kDqLanes + static_cast<int>(args.seed % 2);
  int         other  = (victim + 7) % kDqLanes;
  uint32_t    victims = (1u << victim) | (1u << edc);
  PatternWatch patterns(h, victims);

  // Training with the aggressor pattern on every lane but the victims
  h.reset();
  h.program_timing();
  h.disable_tracking();
  apb.wr(PK_REG_PATTERN, 1);
  apb.wr(PK_REG_VICTIM, victims);
  h.check(apb.rd(PK_REG_PATTERN) == 1 && apb.rd(PK_REG_VICTIM) == victims,
          "%s: PATTERN 0x%x VICTIM 0x%05x read back", test, apb.rd(PK_REG_PATTERN),
          apb.rd(PK_REG_VICTIM));
  h.set_watchdog(600000);
  apb.wr(PK_REG_CTRL, PK_CTRL_TRAIN_START);
  bool done = h.run_until([&] { return h.init_complete(); }, 420000);
  if (!h.check(done, "%s: training with the aggressor pattern not complete", test)) {
    return h.errors();
  }
  h.read_latency();
  h.note("%s: victims 0x%05x, training checked %llu PRBS, %llu FIFO and %llu fixed-pattern RDTR",
         test, victims, static_cast<unsigned long long>(patterns.prbs_bursts),
         static_cast<unsigned long long>(patterns.fifo_bursts),
         static_cast<unsigned long long>(patterns.fixed_bursts));
  h.check(patterns.prbs_bursts > 100, "%s: only %llu PRBS-mode RDTR in training", test,
          static_cast<unsigned long long>(patterns.prbs_bursts));

  // Trained settings against the channel's centres
  uint32_t pass = apb.rd(PK_REG_LANE_PASS);
  h.check(pass == kAllLanes, "%s: LANE_PASS 0x%05x with the aggressor pattern", test, pass);
  for (int lane = 0; lane < kRxLanes; ++lane) {
    uint32_t live    = apb.lane_rd(lane, PK_LN_LIVE_RX);
    double   c_phase = h.channel().read_phase_centre(lane, h.timing().rl, h.restored_gate());
    double   c_upper = h.channel().upper_centre(lane);
    double   c_lower = h.channel().lower_centre(lane);
    h.note("%s: lane %2d %s read phase %d (%.1f), upper %d (%.1f), lower %d (%.1f)", test, lane,
           ((victims >> lane) & 1u) ? "victim   " : "aggressor", PK_LN_RX_PHASE(live), c_phase,
           PK_LN_RX_UPPER(live), c_upper, PK_LN_RX_LOWER(live), c_lower);
    h.check(std::fabs(PK_LN_RX_PHASE(live) - c_phase) <= kTargetSteps &&
                std::fabs(PK_LN_RX_UPPER(live) - c_upper) <= kTargetCodes &&
                std::fabs(PK_LN_RX_LOWER(live) - c_lower) <= kTargetCodes,
            "%s: lane %d trained at phase %u thresholds %u/%u, centres %.1f %.1f/%.1f", test,
            lane, PK_LN_RX_PHASE(live), PK_LN_RX_UPPER(live), PK_LN_RX_LOWER(live), c_phase,
            c_upper, c_lower);
  }
  apb.wr(PK_REG_IRQ_ENABLE, PK_IRQ_EYE_DONE);

  // Victim lane upper eye, clean channel
  Settings    settings = read_settings(h);
  ScanRequest request;
  request.lane   = victim;
  request.bursts = 15;
  uint64_t    before = patterns.prbs_bursts;
  ScanOutcome clean  = run_scan(h, watch, request, test);
  if (!clean.ended) return h.errors();
  h.check(patterns.prbs_bursts - before >= static_cast<uint64_t>(kPoints) * 15,
          "%s: the scan's RDTR were not all in PRBS mode", test);
  check_scan(h, read_ram(h), model_scan(h, victim, false, 15, settings.live_rx[victim]), test);

  // Forced errors: two on the scanned aggressor lane and three on the victim
  // and the EDC victim in every RDTR. Only the scanned lane's count moves.
  const int forced = 2;
  bool      lower  = true;
  patterns.inject  = [&](const DramReadRecord& record) {
    if (record.op != kOpRdtr) return;
    auto force = [&](int lane, int symbol) {
      uint8_t expected = record.symbols[lane][static_cast<size_t>(symbol)];
      uint8_t flipped  = static_cast<uint8_t>(expected ^ (lower ? 1u : 2u));
      int64_t sample   = h.channel().rx_sample_of(lane, record.first_ui + symbol,
                                                  h.codes().rx_pi[lane]);
      h.channel().inject_rx(lane, sample, flipped);
    };
    force(other, 7);
    force(other, 30);
    for (int symbol : {3, 19, 38}) {
      force(victim, symbol);
      force(edc, symbol);
    }
  };
  settings       = read_settings(h);
  request.lane   = other;
  request.lower  = true;
  request.bursts = 2;
  ScanOutcome forced_scan = run_scan(h, watch, request, test);
  patterns.inject         = nullptr;
  if (forced_scan.ended) {
    check_forced(h, read_ram(h), model_scan(h, other, true, 2, settings.live_rx[other]), forced,
                 test);
  }
  h.note("%s: %llu PRBS, %llu FIFO and %llu fixed-pattern RDTR checked in all", test,
         static_cast<unsigned long long>(patterns.prbs_bursts),
         static_cast<unsigned long long>(patterns.fifo_bursts),
         static_cast<unsigned long long>(patterns.fixed_bursts));
  patterns.report(test);
  h.finish();
  return h.errors();
}

}  // namespace

const std::vector<TestInfo>& eye_tests() {
  static const std::vector<TestInfo> list = {
      {"eye_scan", test_eye_scan, false},
      {"eye_scan_abort", test_eye_scan_abort, false},
      {"eye_scan_denied", test_eye_scan_denied, false},
      {"eye_scan_dead_lane", test_eye_scan_dead_lane, false},
      {"eye_scan_training", test_eye_scan_training, false},
      {"aggressor_victim", test_aggressor_victim, false},
  };
  return list;
}

}  // namespace pk

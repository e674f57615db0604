// ============================================================================
// eye.h : eye-scan watch, model and register sequence for tests
// ============================================================================
#ifndef PK_TB_EYE_H
#define PK_TB_EYE_H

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
namespace eye {

constexpr int      kPhases      = 64;
constexpr int      kCodes       = 128;
constexpr int      kPoints      = kPhases * kCodes;
constexpr int      kRamWords    = kPoints / 4;
constexpr int      kTypeRetrain = 1;
constexpr int      kTypeEye     = 2;
constexpr uint32_t kAllLanes    = (1u << kRxLanes) - 1;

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
inline bool train_from_reset(Harness& h, const char* test) {
  h.reset();
  h.program_timing();
  h.disable_tracking();
  return h.train(test, 600000, 420000);
}

inline int bursts_of(int field) { return field == 0 ? 1 : field; }

// Clocks one scan holds the bus, with room for REF and the drain
inline uint64_t scan_limit(Harness& h, int bursts) {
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

inline Settings read_settings(Harness& h) {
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

inline void check_settings_kept(Harness& h, const Settings& before, const char* test,
                                const char* when) {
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

inline uint32_t eye_cfg(int lane, bool lower, int bursts) {
  return (static_cast<uint32_t>(lane) & 0x1Fu) | (lower ? 1u << 8 : 0u) |
         ((static_cast<uint32_t>(bursts) & 0xFu) << 12);
}

using EyeMap = std::array<uint8_t, kPoints>;  // index phase * 128 + code

inline EyeMap read_ram(Harness& h) {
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

inline double phase_ui(Harness& h, int phase) {
  return phase / 64.0 - 40.0 * (h.timing().rl - h.restored_gate() + 6);
}

inline ScanModel model_scan(Harness& h, int lane, bool lower, int bursts, uint32_t live_rx) {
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
inline void check_scan(Harness& h, const EyeMap& map, const ScanModel& model, const char* test) {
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

  // Live codes to hold the other lanes to, when the outputs may be off them
  // at the call (a tracker probe)
  const AfeCodes* live = nullptr;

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

inline int rdtr_between(Harness& h, int64_t from, int64_t to) {
  return h.dram().count_commands(kOpRdtr, from, to);
}

inline ScanOutcome run_scan(Harness& h, EyeWatch& watch, const ScanRequest& request,
                            const char* test) {
  ScanOutcome outcome;
  Apb&        apb = h.apb();
  const char* eye = request.lower ? "lower" : "upper";

  AfeCodes before = request.live ? *request.live : h.codes();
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
inline void check_refresh(Harness& h, int64_t from, int64_t to, const char* test) {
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

inline void check_no_errors_counted(Harness& h, const char* test) {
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

}  // namespace eye
}  // namespace pk

#endif

// ============================================================================
// tests_hold.cpp : held tracker steps across a retrain
// ============================================================================
#include <algorithm>
#include <array>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <string>
#include <vector>

#include "Vpk_slice.h"
#include "ctrl.h"
#include "harness.h"
#include "pk_regs.h"
#include "tests.h"

namespace pk {

namespace {

constexpr uint32_t kAllRx       = (1u << kRxLanes) - 1;
constexpr uint32_t kIrqAll      = 0x7FFu;
constexpr uint64_t kTrainLimit  = 400000;
constexpr int      kTypeTrack   = 0;
constexpr int      kTypeRetrain = 1;
constexpr int      kJumpSteps   = 8;  // PI steps of both phase centres
constexpr int      kJumpCodes   = 6;  // DAC codes of both threshold centres
constexpr double   kSureLag     = 3.0;
constexpr int      kDMargin     = 3;  // TRACK.D_MARGIN reset value
constexpr int      kQuietHyst   = 7;
constexpr int      kQuietGaps   = 4;
constexpr int      kGapMargin   = 8;
constexpr int64_t  kTrackClocks = 60000;
constexpr int64_t  kSampleEvery = 1000;
constexpr double   kTrackLimit  = 3.0;
constexpr int      kReportLimit = 8;

const char* const kKindName[kSettingKinds] = {"read phase", "write phase", "upper threshold",
                                              "lower threshold"};

bool has_kind(int lane, int kind) { return kind != kWritePhase || lane < kTxLanes; }

// ============================================================================
// Bench
// ============================================================================
// A controller refresh gap and the AFE codes that the tracker's probes moved
// inside it
struct Gap {
  int64_t  ref = 0;
  AfeCodes base;
  bool     read      = false;
  bool     write     = false;
  bool     threshold = false;

  bool probed() const { return read || write || threshold; }
};

struct Window {
  int     type  = 0;
  int64_t rise  = -1;
  int64_t grant = -1;
  int64_t fall  = -1;
};

using Settings = std::array<std::array<int, kSettingKinds>, kRxLanes>;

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
    Vpk_slice&    top   = h.dut();
    const int64_t clock = now();
    if (h.in_reset()) {
      req_q = false;
      return;
    }

    const AfeCodes& codes = h.codes();
    if (!gaps.empty() && clock <= gaps.back().ref + h.timing().trfc) {
      Gap& gap = gaps.back();
      for (int lane = 0; lane < kRxLanes; ++lane) {
        if (codes.rx_pi[lane] != gap.base.rx_pi[lane]) gap.read = true;
        if (codes.upper[lane] != gap.base.upper[lane] || codes.lower[lane] != gap.base.lower[lane])
          gap.threshold = true;
        if (lane < kTxLanes && codes.tx_pi[lane] != gap.base.tx_pi[lane]) gap.write = true;
      }
    }
    if (top.dfi_cmd_valid && top.dfi_cmd_op == kOpRef) {
      Gap gap;
      gap.ref  = clock;
      gap.base = codes;
      gaps.push_back(gap);
    }

    const bool req = h.phyupd_req();
    if (req && !req_q) {
      Window window;
      window.type = h.phyupd_type();
      window.rise = clock;
      windows.push_back(window);
    }
    if (req && top.dfi_phyupd_ack && windows.back().grant < 0) windows.back().grant = clock;
    if (!req && req_q) windows.back().fall = clock;
    req_q = req;
  }

  int64_t now() const { return static_cast<int64_t>(h.now()); }
  Apb&    apb() { return h.apb(); }
  int64_t gap_end(size_t index) { return gaps[index].ref + h.timing().trfc; }

  // First gap whose REF follows a clock
  size_t gap_after(int64_t clock) const {
    size_t index = 0;
    while (index < gaps.size() && gaps[index].ref <= clock) ++index;
    return index;
  }

  // Runs until gap `index` has ended, with a margin for the tracker's posts
  bool wait_gap(size_t index, uint64_t limit) {
    return h.run_until(
        [&] { return gaps.size() > index && now() > gap_end(index) + kGapMargin; }, limit);
  }

  // Requests of a type that rose in (from, to]
  int requests(int type, int64_t from, int64_t to) const {
    int count = 0;
    for (const Window& window : windows) {
      if (window.type == type && window.rise > from && window.rise <= to) ++count;
    }
    return count;
  }

  // First request of a type that rose after a clock, once it has fallen
  const Window* wait_window(int type, int64_t after, uint64_t limit) {
    auto found = [&]() -> const Window* {
      for (const Window& window : windows) {
        if (window.type == type && window.rise > after && window.fall >= 0) return &window;
      }
      return nullptr;
    };
    h.run_until([&] { return found() != nullptr; }, limit);
    return found();
  }

  Harness             h;
  std::vector<Gap>    gaps;
  std::vector<Window> windows;
  bool                req_q = false;
};

// ============================================================================
// Settings and centres
// ============================================================================
Settings read_settings(Bench& b, uint16_t rx_offset, uint16_t tx_offset) {
  Settings settings{};
  for (int lane = 0; lane < kRxLanes; ++lane) {
    uint32_t rx                 = b.apb().lane_rd(lane, rx_offset);
    settings[lane][kReadPhase]  = static_cast<int>(PK_LN_RX_PHASE(rx));
    settings[lane][kUpperCode]  = static_cast<int>(PK_LN_RX_UPPER(rx));
    settings[lane][kLowerCode]  = static_cast<int>(PK_LN_RX_LOWER(rx));
    settings[lane][kWritePhase] = 0;
    if (lane < kTxLanes) {
      settings[lane][kWritePhase] =
          static_cast<int>(PK_LN_TX_PHASE(b.apb().lane_rd(lane, tx_offset)));
    }
  }
  return settings;
}

double centre(Bench& b, int lane, int kind) {
  Channel& ch = b.h.channel();
  switch (kind) {
    case kReadPhase: return ch.read_phase_centre(lane, b.h.timing().rl, b.h.restored_gate());
    case kWritePhase: return ch.write_phase_centre(lane);
    case kUpperCode: return ch.upper_centre(lane);
    default: return ch.lower_centre(lane);
  }
}

int sign(double value) { return value > 0.0 ? 1 : (value < 0.0 ? -1 : 0); }

// Kinds whose AFE codes a gap's probes moved
bool gap_probes(const Gap& gap, int kind) {
  switch (kind) {
    case kReadPhase: return gap.read;
    case kWritePhase: return gap.write;
    default: return gap.threshold;
  }
}

// Probed kinds as letters: read phase, write phase, thresholds
std::string kinds(const Gap& gap) {
  std::string text = std::string(gap.read ? "R" : "") + (gap.write ? "W" : "") +
                     (gap.threshold ? "T" : "");
  return text.empty() ? "-" : text;
}

// A threshold is judged only where both probe points, half the trained edge
// width plus D_MARGIN on either side of live, lie inside the DAC range. A
// side nearer its end is not probed and votes by another rule.
bool threshold_probed(Bench& b, int lane, int kind, int live) {
  uint32_t edges = b.apb().lane_rd(lane, PK_LN_EDGE_THR);
  if (kind == kLowerCode) edges >>= 16;
  int low      = static_cast<int>(edges & 0x7Fu);
  int high     = static_cast<int>((edges >> 8) & 0x7Fu);
  int distance = (high - low + 1) / 2 + kDMargin + 1;
  return live - distance >= 0 && live + distance <= 127;
}

// ============================================================================
// Channel step
// ============================================================================
// Both phase centres of every lane move kJumpSteps later and both threshold
// centres kJumpCodes toward the middle of the DAC range, at once. The
// returned signs are the direction of each centre as the model gives it.
Settings jump(Bench& b) {
  Channel& ch = b.h.channel();
  Settings before{}, direction{};
  for (int lane = 0; lane < kRxLanes; ++lane) {
    for (int kind = 0; kind < kSettingKinds; ++kind) {
      if (!has_kind(lane, kind)) continue;
      before[lane][kind] = static_cast<int>(std::lround(centre(b, lane, kind) * 16));
    }
  }

  for (int lane = 0; lane < kRxLanes; ++lane) {
    ch.set_rx_skew(lane, ch.rx_skew(lane) + double(kJumpSteps) / kPiSteps);
    double upper = ch.upper_centre(lane) > 64.0 ? kJumpCodes : -kJumpCodes;
    double lower = ch.lower_centre(lane) > 64.0 ? kJumpCodes : -kJumpCodes;
    ch.set_offsets(lane, ch.upper_offset(lane) + upper, ch.lower_offset(lane) + lower);
  }
  for (int lane = 0; lane < kTxLanes; ++lane) {
    ch.set_tx_skew(lane, ch.tx_skew(lane) - double(kJumpSteps) / kPiSteps);
  }

  for (int lane = 0; lane < kRxLanes; ++lane) {
    for (int kind = 0; kind < kSettingKinds; ++kind) {
      if (!has_kind(lane, kind)) continue;
      int after             = static_cast<int>(std::lround(centre(b, lane, kind) * 16));
      direction[lane][kind] = sign(after - before[lane][kind]);
    }
  }
  return direction;
}

// ============================================================================
// Tracking check
// ============================================================================
struct Figures {
  double   worst[kSettingKinds]      = {};
  int      worst_lane[kSettingKinds] = {};
  uint64_t over                      = 0;
  uint64_t samples                   = 0;
};

void sample(Bench& b, Figures& f, const char* test) {
  Settings live = read_settings(b, PK_LN_LIVE_RX, PK_LN_LIVE_TX);
  for (int lane = 0; lane < kRxLanes; ++lane) {
    for (int kind = 0; kind < kSettingKinds; ++kind) {
      if (!has_kind(lane, kind)) continue;
      double error = std::fabs(live[lane][kind] - centre(b, lane, kind));
      if (error > f.worst[kind]) {
        f.worst[kind]      = error;
        f.worst_lane[kind] = lane;
      }
      if (error <= kTrackLimit + 1e-9) continue;
      if (f.over++ < kReportLimit) {
        b.h.fail("%s: lane %d live %s %d, channel centre %.2f, %.2f away, limit %.0f", test, lane,
                 kKindName[kind], live[lane][kind], centre(b, lane, kind), error, kTrackLimit);
      }
    }
  }
  ++f.samples;
}

// ============================================================================
// track_retrain_hold
// ============================================================================
// At the largest latencies (CMD_DELAY 8, RL 16, WL 8, WCRCL 8, tRFC 160) the
// gap after a swap only verifies it, the next two gaps hold their steps and
// the third posts them with its own (Pathankot-PHY Slice Design
// Description, section 3.4). With HYSTERESIS 1 and every channel centre
// stepped kJumpSteps or kJumpCodes away from live, each probe pair votes
// toward the centre, so every lane holds a step of each kind that the
// holding gaps probed. One whole cycle is watched first to show it.
// TRAIN_START is written once the first or second holding gap has ended, so
// the grant falls before the next REF with one or two gaps' steps held.
//
// The grant drops the held steps (Pathankot-PHY Slice Interface
// Specification, section 5.4), and training loads live, shadow and previous
// alike. HYSTERESIS is set to 7 after the grant. With HYSTERESIS 1 before it
// no vote is left unspent, and the kQuietGaps gaps after the hand-back give
// each setting at most two votes, so nothing can be measured anew. A step
// held at the grant would be posted by the third of them at the latest. The
// channel stands still meanwhile. In those gaps shadow must equal live on
// every lane and no tracking request may rise: any step posted there was
// measured before the retrain. The tracker is then set back to its reset
// value and must follow drift in the other direction at the requirement's
// rates for kTrackClocks, within 3 steps or codes of the centre. The votes
// gathered at HYSTERESIS 7 are cleared when the reset value is written back
// (Pathankot-PHY Slice Interface Specification, section 5.8).
int test_track_retrain_hold(const TestArgs& args) {
  const char* test = "track_retrain_hold";
  Bench       b(args);

  // Training at the largest latencies
  SliceTiming& timing = b.h.timing();
  timing.cmd_delay    = 8;
  timing.rl           = 16;
  timing.wl           = 8;
  timing.wcrcl        = 8;
  b.h.reset();
  b.h.program_timing();
  b.apb().wr(PK_REG_IRQ_ENABLE, kIrqAll);
  uint64_t trained = 0;
  if (!b.h.train(test, kTrainLimit + 100000, kTrainLimit, &trained)) return b.h.errors();
  uint32_t pass = b.apb().rd(PK_REG_LANE_PASS);
  if (!b.h.check(pass == kAllRx, "%s: LANE_PASS 0x%05x after training", test, pass)) {
    return b.h.errors();
  }
  b.h.note("%s: training took %llu clocks, gate %d, tREFI %d, tRFC %d", test,
           static_cast<unsigned long long>(trained), b.h.restored_gate(), timing.trefi,
           timing.trfc);

  // One vote makes a step
  b.apb().wr(PK_REG_TRACK, PK_TRACK(1, 1, kDMargin, 2, 64));
  Controller& ctrl      = b.h.ctrl();
  ctrl.config().traffic = true;
  b.h.run(2000);
  b.apb().wr(PK_REG_IRQ_STATUS, 0xFFFFFFFFu);

  // --------------------------------------------------------------------------
  // Channel step and one hold cycle
  // --------------------------------------------------------------------------
  Settings      toward = jump(b);
  const int64_t jumped = b.now();
  b.h.note("%s: centres stepped at clock %lld, phases %d steps, thresholds %d codes", test,
           static_cast<long long>(jumped), kJumpSteps, kJumpCodes);

  const uint64_t cycle_limit = 8u * static_cast<uint64_t>(timing.trefi);
  const Window*  first       = b.wait_window(kTypeTrack, jumped, cycle_limit);
  if (!b.h.check(first != nullptr && first->grant >= 0,
                 "%s: no tracking swap within %llu clocks of the step", test,
                 static_cast<unsigned long long>(cycle_limit))) {
    return b.h.errors();
  }
  const int64_t swap_a = first->fall;

  // Verify gap, two holding gaps and the posting gap
  const size_t verify_a = b.gap_after(swap_a);
  if (!b.h.check(b.wait_gap(verify_a + 3, cycle_limit),
                 "%s: four gaps after the swap of %lld not seen", test,
                 static_cast<long long>(swap_a))) {
    return b.h.errors();
  }
  b.h.check(b.requests(kTypeTrack, swap_a, b.gap_end(verify_a + 2)) == 0,
            "%s: tracking request before the third gap after the swap of %lld ended", test,
            static_cast<long long>(swap_a));
  const Window* post = b.wait_window(kTypeTrack, b.gaps[verify_a + 3].ref, cycle_limit);
  if (!b.h.check(post != nullptr && post->grant >= 0,
                 "%s: no tracking swap after the posting gap of %lld", test,
                 static_cast<long long>(b.gaps[verify_a + 3].ref))) {
    return b.h.errors();
  }
  const int64_t swap_b = post->fall;
  Settings      live   = read_settings(b, PK_LN_LIVE_RX, PK_LN_LIVE_TX);
  Settings      prev   = read_settings(b, PK_LN_PREV_RX, PK_LN_PREV_TX);
  b.h.check(b.gap_after(swap_a) + 4 == b.gap_after(swap_b),
            "%s: swap of %lld not after the posting gap", test, static_cast<long long>(swap_b));

  // Every lane moved toward its centre on what the three gaps probed
  int stepped = 0, judged = 0, skipped = 0;
  for (int lane = 0; lane < kRxLanes; ++lane) {
    for (int kind = 0; kind < kSettingKinds; ++kind) {
      if (!has_kind(lane, kind)) continue;
      bool probed = false;
      for (size_t gap = verify_a + 1; gap <= verify_a + 3; ++gap) {
        probed |= gap_probes(b.gaps[gap], kind);
      }
      if (!probed) continue;
      bool threshold = kind == kUpperCode || kind == kLowerCode;
      if (threshold && !threshold_probed(b, lane, kind, prev[lane][kind])) {
        ++skipped;
        continue;
      }
      ++judged;
      int step = live[lane][kind] - prev[lane][kind];
      if (step == toward[lane][kind]) {
        ++stepped;
      } else {
        b.h.fail("%s: lane %d %s moved %d at the swap of %lld, centre %.2f from %d, expected %+d",
                 test, lane, kKindName[kind], step, static_cast<long long>(swap_b),
                 centre(b, lane, kind), prev[lane][kind], toward[lane][kind]);
      }
    }
  }
  b.h.note("%s: hold cycle, swap %lld, gaps %lld %lld %lld %lld probed %s / %s / %s / %s, %d of "
           "%d settings stepped toward the centre, %d thresholds near a rail not judged",
           test, static_cast<long long>(swap_a), static_cast<long long>(b.gaps[verify_a].ref),
           static_cast<long long>(b.gaps[verify_a + 1].ref),
           static_cast<long long>(b.gaps[verify_a + 2].ref),
           static_cast<long long>(b.gaps[verify_a + 3].ref), kinds(b.gaps[verify_a]).c_str(),
           kinds(b.gaps[verify_a + 1]).c_str(), kinds(b.gaps[verify_a + 2]).c_str(),
           kinds(b.gaps[verify_a + 3]).c_str(), stepped, judged, skipped);
  b.h.check(!b.gaps[verify_a].probed(), "%s: the gap after the swap of %lld moved a probe", test,
            static_cast<long long>(swap_a));

  // --------------------------------------------------------------------------
  // Retrain granted after a holding gap, before the next REF
  // --------------------------------------------------------------------------
  // Odd seeds write TRAIN_START after the second holding gap and even seeds
  // after the first, so the steps of two gaps or of one are held.
  const int    holding  = args.seed % 2 == 0 ? 1 : 2;
  const size_t verify_b = b.gap_after(swap_b);
  if (!b.h.check(b.wait_gap(verify_b + holding, cycle_limit),
                 "%s: %d gaps after the swap of %lld not seen", test, holding + 1,
                 static_cast<long long>(swap_b))) {
    return b.h.errors();
  }
  const std::vector<Gap> holds(b.gaps.begin() + verify_b + 1,
                               b.gaps.begin() + verify_b + 1 + holding);
  const int64_t          hold_end = b.gap_end(verify_b + holding);
  b.h.check(b.requests(kTypeTrack, swap_b, b.now()) == 0,
            "%s: tracking request after the swap of %lld, before the retrain", test,
            static_cast<long long>(swap_b));
  b.h.check(!b.gaps[verify_b].probed(), "%s: the gap after the swap of %lld moved a probe", test,
            static_cast<long long>(swap_b));
  std::string hold_kinds;
  for (const Gap& gap : holds) {
    b.h.check(gap.probed(), "%s: the holding gap of %lld moved no probe", test,
              static_cast<long long>(gap.ref));
    hold_kinds += (hold_kinds.empty() ? "" : " / ") + kinds(gap);
  }

  // Held steps that the model makes certain, from live after the last swap
  int held = 0, held_lanes = 0, probed_lanes = 0;
  for (int lane = 0; lane < kRxLanes; ++lane) {
    int lane_held = 0, lane_probed = 0;
    for (int kind = 0; kind < kSettingKinds; ++kind) {
      if (!has_kind(lane, kind)) continue;
      bool probed = false;
      for (const Gap& gap : holds) probed |= gap_probes(gap, kind);
      double lag = (centre(b, lane, kind) - live[lane][kind]) * toward[lane][kind];
      lane_probed += probed;
      lane_held += probed && lag >= kSureLag;
    }
    held += lane_held;
    held_lanes += lane_held > 0;
    probed_lanes += lane_probed > 0;
  }
  uint32_t irq = b.apb().rd(PK_REG_IRQ_STATUS);
  b.h.check((irq & (PK_IRQ_ROLLBACK | PK_IRQ_CLAMP | PK_IRQ_LIMIT)) == 0,
            "%s: IRQ_STATUS 0x%03x before the retrain, a lane may not hold its step", test, irq);
  b.h.check(held > 0 && held_lanes == probed_lanes,
            "%s: %d of %d probed lanes hold a step at least %.0f from the centre", test,
            held_lanes, probed_lanes, kSureLag);

  ctrl.config().traffic = false;
  b.apb().wr(PK_REG_CTRL, PK_CTRL_TRAIN_START);
  const int64_t started = b.now();
  bool granted = b.h.run_until(
      [&] {
        return !b.windows.empty() && b.windows.back().type == kTypeRetrain &&
               b.windows.back().grant >= 0;
      },
      2000);
  if (!b.h.check(granted, "%s: retrain not granted within 2000 clocks of TRAIN_START", test)) {
    return b.h.errors();
  }
  const Window  retrain = b.windows.back();
  b.apb().wr(PK_REG_TRACK, PK_TRACK(1, kQuietHyst, kDMargin, 2, 64));
  b.h.note("%s: %d holding gaps from %lld probed %s, %d steps held on %d lanes, TRAIN_START at "
           "%lld, retrain granted at %lld",
           test, holding, static_cast<long long>(holds.front().ref), hold_kinds.c_str(), held,
           held_lanes, static_cast<long long>(started), static_cast<long long>(retrain.grant));
  b.h.check(retrain.grant > hold_end && retrain.grant < holds.back().ref + timing.trefi,
            "%s: retrain granted at %lld, outside %lld to %lld", test,
            static_cast<long long>(retrain.grant), static_cast<long long>(hold_end),
            static_cast<long long>(holds.back().ref + timing.trefi));

  bool done = b.h.run_until([&] { return b.windows.back().fall >= 0; }, kTrainLimit);
  if (!b.h.check(done, "%s: retrain from %lld not finished within %llu clocks", test,
                 static_cast<long long>(retrain.grant),
                 static_cast<unsigned long long>(kTrainLimit))) {
    return b.h.errors();
  }
  const int64_t handed = b.windows.back().fall;
  b.h.read_latency();
  pass = b.apb().rd(PK_REG_LANE_PASS);
  b.h.check(pass == kAllRx, "%s: LANE_PASS 0x%05x after the retrain", test, pass);
  TrainedError error = b.h.trained_error(kAllRx);
  b.h.note("%s: retrain took %lld clocks, gate %d, training error read %.2f write %.2f upper %.2f "
           "lower %.2f",
           test, static_cast<long long>(handed - retrain.grant), b.h.restored_gate(),
           error.worst[kReadPhase], error.worst[kWritePhase], error.worst[kUpperCode],
           error.worst[kLowerCode]);
  ctrl.config().traffic = true;

  // --------------------------------------------------------------------------
  // No step posted in the gaps after the hand-back
  // --------------------------------------------------------------------------
  // Shadow against live at the end of every gap. A step posted there is
  // swapped in within a few clocks by the prompt controller, so a tracking
  // request is followed to its swap and the step read as live less previous,
  // which the retrain loaded equal.
  const size_t quiet_first = b.gap_after(handed);
  int          stale = 0, stale_old = 0, stale_held = 0, reported = 0, quiet_gaps = 0;
  auto stale_step = [&](int lane, int kind, int from, int to, const char* where) {
    int step = to - from;
    ++stale;
    stale_old += sign(step) == toward[lane][kind];
    stale_held += to == live[lane][kind] + toward[lane][kind];
    if (reported++ < kReportLimit) {
      b.h.fail("%s: %s, lane %d %s moved %+d (%d to %d), expected no step. Live before the "
               "retrain %d, its held step %+d",
               test, where, lane, kKindName[kind], step, from, to, live[lane][kind],
               toward[lane][kind]);
    }
  };
  auto tracking_request = [&]() -> size_t {
    for (size_t index = 0; index < b.windows.size(); ++index) {
      if (b.windows[index].type == kTypeTrack && b.windows[index].rise > handed) return index;
    }
    return b.windows.size();
  };
  for (int gap = 0; gap < kQuietGaps && stale == 0; ++gap) {
    const size_t index = quiet_first + gap;
    bool         ended = b.h.run_until(
        [&] {
          return tracking_request() < b.windows.size() ||
                 (b.gaps.size() > index && b.now() > b.gap_end(index) + kGapMargin);
        },
        2u * static_cast<uint64_t>(timing.trefi));
    if (!b.h.check(ended, "%s: gap %d after the retrain not seen", test, gap)) {
      return b.h.errors();
    }
    ++quiet_gaps;
    char   where[96];
    size_t request = tracking_request();
    if (request < b.windows.size()) {
      b.h.run_until([&] { return b.windows[request].fall >= 0; }, 4000);
      Settings after = read_settings(b, PK_LN_LIVE_RX, PK_LN_LIVE_TX);
      Settings prev  = read_settings(b, PK_LN_PREV_RX, PK_LN_PREV_TX);
      std::snprintf(where, sizeof where, "swap of the request at %lld, %lld clocks after the "
                    "hand-back", static_cast<long long>(b.windows[request].rise),
                    static_cast<long long>(b.windows[request].rise - handed));
      for (int lane = 0; lane < kRxLanes; ++lane) {
        for (int kind = 0; kind < kSettingKinds; ++kind) {
          if (has_kind(lane, kind) && after[lane][kind] != prev[lane][kind])
            stale_step(lane, kind, prev[lane][kind], after[lane][kind], where);
        }
      }
      b.h.check(stale > 0, "%s: %s moved no setting", test, where);
      break;
    }

    Settings shadow  = read_settings(b, PK_LN_SHADOW_RX, PK_LN_SHADOW_TX);
    Settings current = read_settings(b, PK_LN_LIVE_RX, PK_LN_LIVE_TX);
    std::snprintf(where, sizeof where, "shadow after gap %d (REF %lld)", gap,
                  static_cast<long long>(b.gaps[quiet_first + gap].ref));
    for (int lane = 0; lane < kRxLanes; ++lane) {
      for (int kind = 0; kind < kSettingKinds; ++kind) {
        if (has_kind(lane, kind) && shadow[lane][kind] != current[lane][kind])
          stale_step(lane, kind, current[lane][kind], shadow[lane][kind], where);
      }
    }
  }
  const int posted = b.requests(kTypeTrack, handed, b.now());
  b.h.note("%s: hand-back at %lld, gaps watched %d, settings stepped %d (%d in the direction "
           "before the retrain, %d to the live value before it plus its held step), tracking "
           "requests %d",
           test, static_cast<long long>(handed), quiet_gaps, stale, stale_old, stale_held, posted);
  b.h.check(posted == 0, "%s: %d tracking requests after the retrain, expected none", test,
            posted);
  if (stale > 0 || posted > 0) {
    b.h.finish();
    return b.h.errors();
  }

  // --------------------------------------------------------------------------
  // Tracking of drift in the other direction
  // --------------------------------------------------------------------------
  b.apb().wr(PK_REG_TRACK, PK_TRACK(1, 2, kDMargin, 2, 64));
  Channel& ch = b.h.channel();
  for (int lane = 0; lane < kRxLanes; ++lane) {
    // Skew moves the read centre with it and the write centre and threshold
    // centres against it
    ch.set_drift_direction(DriftKind::RxTiming, lane, -toward[lane][kReadPhase]);
    ch.set_drift_direction(DriftKind::Upper, lane, toward[lane][kUpperCode]);
    ch.set_drift_direction(DriftKind::Lower, lane, toward[lane][kLowerCode]);
    if (lane < kTxLanes) {
      ch.set_drift_direction(DriftKind::TxTiming, lane, toward[lane][kWritePhase]);
    }
  }
  ch.set_drift(true);
  const uint64_t swaps_before = b.h.update_swaps();
  Settings       start        = read_settings(b, PK_LN_LIVE_RX, PK_LN_LIVE_TX);
  Figures        f;
  const int64_t  track_start = b.now();
  for (int64_t next = track_start + kSampleEvery; next <= track_start + kTrackClocks;
       next += kSampleEvery) {
    if (b.now() < next) b.h.run(static_cast<uint64_t>(next - b.now()));
    sample(b, f, test);
  }
  ctrl.config().traffic = false;
  ctrl.drain();
  b.h.run(static_cast<uint64_t>(timing.cmd_delay + timing.wl + 8));

  Settings end   = read_settings(b, PK_LN_LIVE_RX, PK_LN_LIVE_TX);
  int      moved = 0, against = 0;
  for (int lane = 0; lane < kRxLanes; ++lane) {
    for (int kind = 0; kind < kSettingKinds; ++kind) {
      if (!has_kind(lane, kind)) continue;
      int step = sign(end[lane][kind] - start[lane][kind]);
      moved += step == -toward[lane][kind];
      against += step == toward[lane][kind];
    }
  }
  const uint64_t swaps = b.h.update_swaps() - swaps_before;
  for (int kind = 0; kind < kSettingKinds; ++kind) {
    b.h.note("%s: largest %s error %.2f (lane %d) over %lld clocks of drift", test,
             kKindName[kind], f.worst[kind], f.worst_lane[kind],
             static_cast<long long>(kTrackClocks));
  }
  b.h.note("%s: %llu samples, %llu over %.0f, %llu swaps, %d settings moved with the new drift, "
           "%d against it, %llu drift steps",
           test, static_cast<unsigned long long>(f.samples),
           static_cast<unsigned long long>(f.over), kTrackLimit,
           static_cast<unsigned long long>(swaps), moved, against,
           static_cast<unsigned long long>(ch.drift_steps()));
  b.h.check(f.over == 0, "%s: %llu settings over %.0f from the centre", test,
            static_cast<unsigned long long>(f.over), kTrackLimit);
  b.h.check(swaps > 0, "%s: no tracking swap in %lld clocks of drift", test,
            static_cast<long long>(kTrackClocks));

  uint32_t proto = b.apb().rd(PK_REG_PROTO);
  irq            = b.apb().rd(PK_REG_IRQ_STATUS);
  b.h.note("%s: IRQ_STATUS 0x%03x, PROTO 0x%x, %llu reads checked, %llu mismatches", test, irq,
           proto, static_cast<unsigned long long>(ctrl.reads_checked()),
           static_cast<unsigned long long>(ctrl.mismatches()));
  b.h.check(proto == 0, "%s: PROTO 0x%x", test, proto);
  uint32_t wrong = PK_IRQ_PROTO | PK_IRQ_UPD_TIMEOUT | PK_IRQ_UPD_DEADLINE | PK_IRQ_ALARM |
                   PK_IRQ_ESCALATION | PK_IRQ_DEAD_LANE;
  b.h.check((irq & wrong) == 0, "%s: IRQ_STATUS 0x%03x", test, irq);
  b.h.check(ctrl.mismatches() == 0, "%s: %llu reads differ from the written data", test,
            static_cast<unsigned long long>(ctrl.mismatches()));
  b.h.finish();
  return b.h.errors();
}

}  // namespace

const std::vector<TestInfo>& hold_tests() {
  static const std::vector<TestInfo> list = {
      {"track_retrain_hold", test_track_retrain_hold, false},
  };
  return list;
}

}  // namespace pk

// ============================================================================
// tests_cfg.cpp : tracker settings changed in operation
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
#include "track.h"

namespace pk {

namespace {

using namespace trk;

constexpr int64_t  kRunClocks      = 300000;
constexpr uint32_t kTrackReset     = 0x00402035u;
constexpr int      kGapMargin      = 8;    // clocks after tRFC still left to the probes
constexpr int64_t  kSampleQuiet    = 200;  // clocks kept free of APB reads before a change
constexpr int      kPlaceSpan      = 64;   // clocks before and after a gap that count as near it
constexpr int      kExcursionLimit = 4;    // excursions on the AFE codes printed one by one

// Directed case: HYSTERESIS held at 7 for 12 gaps, then 2. A setting is
// probed in every other gap, so 12 gaps give it six votes, one short of a
// step, and it lags by the drift of that time (1.2 steps) plus the 2 votes
// it needs at the new level. From the raise until kDirectedWait gaps after
// the lowering the lag is not judged. Every step posted in that time is,
// and one that leaves its setting more than 3 from the centre and further
// from it than before fails.
constexpr int kLeadGaps     = 16;
constexpr int kDirectedHold = 12;
constexpr int kDirectedWait = 16;

// ----------------------------------------------------------------------------
// Limits of the changes
// ----------------------------------------------------------------------------
// HYSTERESIS 7 needs seven votes and a setting is probed in every other gap,
// so a setting makes no step while it is held. A value above the reset
// value is written at most 3 intervals after the last REF, which holds it
// for at most four refresh intervals (4,096 clocks). Timing drift of one
// step per 10,000 clocks moves a phase centre 0.41 steps in that time.
constexpr int kHighHoldMost = 3;

// D = half the trained eye width plus D_MARGIN. By the channel model's bit
// error rates, margins of 3 to 5 put both points of a pair where one step or
// code of centre movement changes their sums over four bursts by more than
// one error, so the pair votes. At 2 a threshold pair stays silent until the
// centre is 2 codes off, and from 6 a phase pair sits on the plateau of a
// neighbouring symbol's errors.
constexpr int kMarginLeast = 3;
constexpr int kMarginMost  = 5;

// The drift plan keeps every threshold centre within codes 12 to 115, so a
// tracked threshold never comes within 9 codes of a DAC end. D_FLOOR up to 8
// therefore never holds an accumulator that should move.
constexpr int kFloorMost = 8;

// Timing drift can carry a phase centre 30 steps (300,000 / 10,000) from its
// trained value in this run, and training leaves the setting within 2 of the
// centre. A setting up to 3 past a centre 32 from the trained value is at 35,
// so RANGE is never set below 36, where no step that keeps the bound is
// clamped. Thresholds drift at most 15 codes.
constexpr int kRangeLeast = 36;

// A tracked setting can already sit 2.5 from its centre when ENABLE is
// cleared, so the tracker is kept off for at most two refresh intervals.
// Timing drift moves a phase centre 0.21 steps and threshold drift 0.11
// codes in 2,048 clocks.
constexpr int64_t kOffMost = 2048;

// ============================================================================
// TRACK register
// ============================================================================
enum Field { kEnable, kHysteresis, kMargin, kFloor, kRange, kFields };
const char* const kFieldName[kFields] = {"ENABLE", "HYSTERESIS", "D_MARGIN", "D_FLOOR", "RANGE"};
// Direction names: lowered (cleared, shrunk) and raised (set, widened)
const char* const kDownName[kFields] = {"cleared", "lowered", "lowered", "lowered", "shrunk"};
const char* const kUpName[kFields]   = {"set", "raised", "raised", "raised", "widened"};

struct Track {
  int enable     = 1;
  int hysteresis = 2;
  int margin     = 3;
  int floor      = 2;
  int range      = 64;

  uint32_t word() const { return PK_TRACK(enable, hysteresis, margin, floor, range); }
  int      value(int field) const {
    switch (field) {
      case kEnable: return enable;
      case kHysteresis: return std::max(1, hysteresis);  // zero acts as 1
      case kMargin: return margin;
      case kFloor: return floor;
      default: return range;
    }
  }
};

// ============================================================================
// Gaps and changes
// ============================================================================
// Controller refresh gap and the AFE codes that the tracker's probes moved
struct Gap {
  int64_t  ref = 0;
  AfeCodes base;
  bool     read       = false;
  bool     write      = false;
  bool     threshold  = false;
  bool     after_swap = false;  // first gap after a swap, which verifies it
  bool     pending    = false;  // tracking request high at the REF
};

enum Place { kBefore, kInside, kAfter, kBetween, kPlaces };
const char* const kPlaceName[kPlaces] = {"before", "inside", "after", "between"};
enum GapKind { kReceiveGap, kWriteGap, kIdleGap, kGapKinds };
const char* const kGapKindName[kGapKinds] = {"receive", "write", "no probe"};

struct Change {
  int64_t clock = 0;
  Track   from;
  Track   to;
  int     field = 0;
  bool    raised = false;
  bool    directed = false;
};

// Largest distance per kind over a stretch of clocks
struct Stretch {
  std::array<double, kKinds>  worst{};
  std::array<int, kKinds>     lane{};
  std::array<int64_t, kKinds> clock{};
};

// ============================================================================
// Run
// ============================================================================
struct ConfigRun {
  explicit ConfigRun(const TestArgs& args) : b(args) {
    b.h.add_monitor([this] { step(); });
  }

  // --------------------------------------------------------------------------
  // Every clock
  // --------------------------------------------------------------------------
  void step() {
    if (b.h.in_reset() || !b.h.init_complete()) return;
    const int64_t   clock = b.now();
    const AfeCodes& codes = b.h.codes();
    const int       trfc  = b.h.timing().trfc;

    if (!b.refs.empty() && b.refs.back() == clock) {
      Gap gap;
      gap.ref        = clock;
      gap.base       = codes;
      gap.after_swap = b.h.update_swaps() != swaps_at_ref;
      gap.pending    = b.h.phyupd_req();
      swaps_at_ref   = b.h.update_swaps();
      gaps.push_back(gap);
    }
    if (!gaps.empty() && clock <= gaps.back().ref + trfc) {
      Gap& gap = gaps.back();
      for (int lane = 0; lane < kRxLanes; ++lane) {
        if (codes.rx_pi[lane] != gap.base.rx_pi[lane]) gap.read = true;
        if (codes.upper[lane] != gap.base.upper[lane] || codes.lower[lane] != gap.base.lower[lane])
          gap.threshold = true;
        if (lane < kTxLanes && codes.tx_pi[lane] != gap.base.tx_pi[lane]) gap.write = true;
      }
    }

    // Outside gaps the AFE codes are the live settings
    if (!checking) return;
    if (!gaps.empty() && clock <= gaps.back().ref + trfc + kGapMargin) return;
    if (b.h.phyupd_req() && b.h.phyupd_type() != 0) return;
    check_codes(codes);
  }

  // PI codes carry no position, so a phase is judged against the centre
  // nearest its PI code, which is exact for any error under 32 steps
  void check_codes(const AfeCodes& codes) {
    Channel&  ch   = b.h.channel();
    const int rl   = b.h.timing().rl;
    const int gate = b.h.restored_gate();
    for (int lane = 0; lane < kRxLanes; ++lane) {
      judge(kRead, lane, codes.rx_pi[lane], ch.read_phase_centre(lane, rl, gate), true);
      judge(kUpper, lane, codes.upper[lane], ch.upper_centre(lane), false);
      judge(kLower, lane, codes.lower[lane], ch.lower_centre(lane), false);
      if (lane < kTxLanes) {
        judge(kWrite, lane, codes.tx_pi[lane], ch.write_phase_centre(lane), true);
      }
    }
  }

  // An excursion over the limit is reported once, at its first clock
  void judge(int kind, int lane, int code, double centre, bool phase) {
    if (phase) centre += kPiSteps * std::round((code - centre) / kPiSteps);
    const double error = std::fabs(code - centre);
    if (error > stretch.worst[kind]) {
      stretch.worst[kind] = error;
      stretch.lane[kind]  = lane;
      stretch.clock[kind] = b.now();
    }
    if (lag_excused()) return;
    if (error > per_clock.worst[kind]) {
      per_clock.worst[kind]       = error;
      per_clock.worst_lane[kind]  = lane;
      per_clock.worst_clock[kind] = b.now();
    }
    const bool over = error > kTrackLimit + 1e-9;
    per_clock.over[kind] += over;
    if (over && !over_now[lane][kind]) {
      ++excursions;
      if (excursions <= kExcursionLimit) {
        b.h.fail("track_config_change: lane %d %s code %d on the AFE port, %.2f from its centre "
                 "%.2f, limit %.0f",
                 lane, kKindName[kind], code, error, centre, kTrackLimit);
        note_last_change();
      }
    }
    over_now[lane][kind] = over;
  }

  bool lag_excused() const {
    return excused_from >= 0 && b.now() >= excused_from && b.now() <= excused_to;
  }

  void note_last_change() {
    if (changes.empty()) return;
    const Change& last = changes.back();
    b.h.note("track_config_change: last change at clock %lld, %s %d to %d (TRACK 0x%08x to "
             "0x%08x), %lld clocks before",
             static_cast<long long>(last.clock), kFieldName[last.field],
             last.from.value(last.field), last.to.value(last.field), last.from.word(),
             last.to.word(), static_cast<long long>(b.now() - last.clock));
  }

  // --------------------------------------------------------------------------
  // Clocks with samples
  // --------------------------------------------------------------------------
  // Live registers are read every 1,000 clocks and after every swap, except
  // just before a change, so that the change lands on its planned clock.
  void advance_to(int64_t target) {
    while (b.now() < target) {
      if (target - b.now() <= kSampleQuiet) {
        b.h.run(static_cast<uint64_t>(target - b.now()));
        break;
      }
      b.h.run_until(
          [&] {
            return b.now() >= target - kSampleQuiet || b.h.update_swaps() != swaps_seen ||
                   b.now() >= last_sample + kSampleEvery;
          },
          static_cast<uint64_t>(target - b.now()));
      const bool swapped = b.h.update_swaps() != swaps_seen;
      if (swapped || b.now() >= last_sample + kSampleEvery) take_sample(swapped);
    }
  }

  void take_sample(bool swapped) {
    swaps_seen = b.h.update_swaps();
    if (!lag_excused()) sample(b, sampled, Judge(), "track_config_change");
    last_sample = b.now();
    bool first = !changes.empty() && !first_swap_seen;
    if (swapped && (first || lag_excused())) {
      first_swap_seen = true;
      steps(first);
    }
  }

  // Steps of a swap, toward or away from the centre. A step that leaves its
  // setting over the limit and further from the centre fails.
  void steps(bool first) {
    Channel& ch   = b.h.channel();
    int      rl   = b.h.timing().rl;
    int      gate = b.h.restored_gate();
    int      toward = 0, away = 0;
    double   worst  = 0.0;
    for (int lane = 0; lane < kRxLanes; ++lane) {
      uint32_t live = b.h.apb().lane_rd(lane, PK_LN_LIVE_RX);
      uint32_t prev = b.h.apb().lane_rd(lane, PK_LN_PREV_RX);
      int      now[kKinds] = {static_cast<int>(PK_LN_RX_PHASE(live)), 0,
                              static_cast<int>(PK_LN_RX_UPPER(live)),
                              static_cast<int>(PK_LN_RX_LOWER(live))};
      int      old[kKinds] = {static_cast<int>(PK_LN_RX_PHASE(prev)), 0,
                              static_cast<int>(PK_LN_RX_UPPER(prev)),
                              static_cast<int>(PK_LN_RX_LOWER(prev))};
      double centre[kKinds] = {ch.read_phase_centre(lane, rl, gate), 0.0, ch.upper_centre(lane),
                               ch.lower_centre(lane)};
      if (lane < kTxLanes) {
        uint32_t live_tx = b.h.apb().lane_rd(lane, PK_LN_LIVE_TX);
        uint32_t prev_tx = b.h.apb().lane_rd(lane, PK_LN_PREV_TX);
        now[kWrite]      = static_cast<int>(PK_LN_TX_PHASE(live_tx));
        old[kWrite]      = static_cast<int>(PK_LN_TX_PHASE(prev_tx));
        centre[kWrite]   = ch.write_phase_centre(lane);
      }
      for (int kind = 0; kind < kKinds; ++kind) {
        if (kind == kWrite && lane >= kTxLanes) continue;
        if (now[kind] == old[kind]) continue;
        double after  = std::fabs(now[kind] - centre[kind]);
        double before = std::fabs(old[kind] - centre[kind]);
        worst         = std::max(worst, after);
        if (after < before) ++toward;
        else ++away;
        if (after > kTrackLimit + 1e-9 && after > before && ++bad_steps <= kReportLimit) {
          b.h.fail("track_config_change: lane %d %s stepped from %d to %d, %.2f from its centre "
                   "%.2f, limit %.0f",
                   lane, kKindName[kind], old[kind], now[kind], after, centre[kind], kTrackLimit);
          note_last_change();
        }
      }
    }
    const Change& last = changes.back();
    steps_toward += toward;
    steps_away += away;
    b.h.note("track_config_change: %s swap after %s%s %d to %d (clock %lld) ends at %lld, %d "
             "steps toward the centre, %d away, largest error of a stepped setting %.2f",
             first ? "first" : "a", last.directed ? "the reported case, " : "",
             kFieldName[last.field], last.from.value(last.field), last.to.value(last.field),
             static_cast<long long>(last.clock), static_cast<long long>(b.now()), toward, away,
             worst);
  }

  // --------------------------------------------------------------------------
  // Changes
  // --------------------------------------------------------------------------
  // Clock `gaps_ahead` refresh intervals after the last REF, at a random
  // offset within the place asked for
  int64_t target(int place, int gaps_ahead) {
    const int trefi = b.h.timing().trefi, trfc = b.h.timing().trfc;
    auto      pick  = [&](int64_t low, int64_t high) {
      return low + static_cast<int64_t>(b.rng() % static_cast<uint64_t>(high - low + 1));
    };
    int64_t offset = 0;
    switch (place) {
      case kBefore: offset = pick(-kPlaceSpan, -1); break;
      case kInside: offset = pick(0, trfc - 1); break;
      case kAfter: offset = pick(trfc, trfc + kPlaceSpan - 1); break;
      default: offset = pick(trfc + kPlaceSpan, trefi - kPlaceSpan - 1); break;
    }
    int64_t clock = b.refs.back() + static_cast<int64_t>(gaps_ahead) * trefi + offset;
    return std::max(clock, b.now() + 1);
  }

  void write(const Track& to, int field, int gaps_ahead, bool directed = false) {
    write_at(to, field, target(next_place, gaps_ahead), directed);
  }

  void write_at(const Track& to, int field, int64_t clock, bool directed = false) {
    advance_to(clock);
    next_place = (next_place + 1) % kPlaces;
    Change change;
    change.from     = track;
    change.to       = to;
    change.field    = field;
    change.raised   = to.value(field) > track.value(field);
    change.directed = directed;
    b.h.apb().wr(PK_REG_TRACK, to.word());
    change.clock = b.now();
    changes.push_back(change);
    track           = to;
    first_swap_seen = false;
  }

  void hold(int gaps) {
    advance_to(b.refs.back() + static_cast<int64_t>(gaps) * b.h.timing().trefi);
  }

  int random(int low, int high) {
    return low + static_cast<int>(b.rng() % static_cast<uint64_t>(high - low + 1));
  }

  // --------------------------------------------------------------------------
  // Episodes, each from and back to the reset value
  // --------------------------------------------------------------------------
  void hysteresis_high() {
    Track to      = track;
    to.hysteresis = 7;
    write(to, kHysteresis, random(3, 6));
    to.hysteresis = random(0, 2);  // zero acts as 1
    write(to, kHysteresis, random(2, kHighHoldMost));
    if (to.hysteresis != 2) {
      to.hysteresis = 2;
      write(to, kHysteresis, random(2, 6));
    }
  }

  void hysteresis_low() {
    Track to      = track;
    to.hysteresis = random(0, 1);
    write(to, kHysteresis, random(3, 6));
    to.hysteresis = random(3, 7);
    write(to, kHysteresis, random(2, 6));
    to.hysteresis = 2;
    write(to, kHysteresis, random(2, kHighHoldMost));
  }

  void margin() {
    Track to  = track;
    to.margin = random(kMarginLeast + 1, kMarginMost);
    write(to, kMargin, random(3, 6));
    if (to.margin == kMarginMost && (b.rng() & 1)) {
      to.margin = kMarginMost - 1;
      write(to, kMargin, random(2, 5));
    }
    to.margin = kMarginLeast;
    write(to, kMargin, random(2, 5));
  }

  void floor() {
    Track to = track;
    do {
      to.floor = random(0, kFloorMost);
    } while (to.floor == track.floor);
    write(to, kFloor, random(3, 6));
    to.floor = 2;
    write(to, kFloor, random(2, 5));
  }

  void range() {
    Track to = track;
    to.range = random(kRangeLeast, 63);
    write(to, kRange, random(3, 6));
    to.range = random(65, 255);
    write(to, kRange, random(2, 5));
    to.range = 64;
    write(to, kRange, random(2, 5));
  }

  void enable() {
    Track to  = track;
    to.enable = 0;
    write(to, kEnable, random(3, 6));
    const int64_t off = b.now();
    to.enable         = 1;
    write_at(to, kEnable, std::min(target(next_place, 1), off + kOffMost));
    longest_off = std::max(longest_off, changes.back().clock - off);
  }

  // --------------------------------------------------------------------------
  // Where each change landed
  // --------------------------------------------------------------------------
  void classify(const Change& change, int& place, const Gap*& gap) {
    const int trfc = b.h.timing().trfc;
    auto      next = std::upper_bound(gaps.begin(), gaps.end(), change.clock,
                                      [](int64_t clock, const Gap& g) { return clock < g.ref; });
    place = kBetween;
    gap   = nullptr;
    if (next != gaps.begin()) {
      const Gap& last = *(next - 1);
      if (change.clock < last.ref + trfc) {
        place = kInside;
        gap   = &last;
        return;
      }
      if (change.clock < last.ref + trfc + kPlaceSpan) {
        place = kAfter;
        gap   = &last;
        return;
      }
    }
    if (next != gaps.end() && next->ref - change.clock <= kPlaceSpan) {
      place = kBefore;
      gap   = &*next;
      return;
    }
    if (next != gaps.end()) gap = &*next;
  }

  static int gap_kind(const Gap& gap) {
    if (gap.read || gap.threshold) return kReceiveGap;
    if (gap.write) return kWriteGap;
    return kIdleGap;
  }

  Bench               b;
  Track               track;
  std::vector<Gap>    gaps;
  std::vector<Change> changes;
  Figures             sampled;
  Figures             per_clock;
  Stretch             stretch;
  std::array<std::array<bool, kKinds>, kRxLanes> over_now{};
  bool     checking        = false;
  bool     first_swap_seen = true;
  uint64_t swaps_at_ref    = 0;
  uint64_t swaps_seen      = 0;
  int64_t  last_sample     = 0;
  int64_t  longest_off     = 0;
  int      next_place      = 0;
  int      excursions      = 0;
  int      bad_steps       = 0;
  int64_t  excused_from    = -1;
  int64_t  excused_to      = -1;
  int      steps_toward    = 0;
  int      steps_away      = 0;
};

// ============================================================================
// track_config_change
// ============================================================================
// Training, then 300,000 clocks of drift and traffic as in track_drift while
// every field of TRACK is changed at planned points of the refresh cycle.
// The reported case comes first: HYSTERESIS 7 for 12 gaps, then back to 2.
// Episodes of the other changes follow in a seeded order, each returning to
// the reset value, with their writes placed in turn before, inside, just
// after and between refresh gaps. Every clock outside the gaps the AFE codes
// are held within 3 of the channel model's centres, and the live registers
// are read and judged every 1,000 clocks and after every swap.
int test_track_config_change(const TestArgs& args) {
  const char* test = "track_config_change";
  ConfigRun   run(args);
  Bench&      b = run.b;
  if (!bring_up(b, kDefault, test)) return b.h.errors();
  check_trained(b, test);
  uint32_t reset_value = apb(b).rd(PK_REG_TRACK);
  if (!b.h.check(reset_value == kTrackReset, "%s: TRACK 0x%08x after training, reset value "
                 "0x%08x", test, reset_value, kTrackReset)) {
    return b.h.errors();
  }

  plan_drift(b, kRunClocks);
  Counts      before = b.counts();
  Controller& ctrl   = b.h.ctrl();
  const int64_t start = b.now();
  const int64_t end   = start + kRunClocks;
  ctrl.config().traffic = true;
  b.h.set_watchdog(static_cast<uint64_t>(kRunClocks) + 200000);
  run.checking    = true;
  run.last_sample = start;
  run.swaps_seen  = b.h.update_swaps();
  if (!b.h.run_until([&] { return !b.refs.empty() && b.refs.back() > start; }, 4000)) {
    b.h.fail("%s: no controller REF within 4000 clocks", test);
    return b.h.errors();
  }

  // --------------------------------------------------------------------------
  // Reported case
  // --------------------------------------------------------------------------
  Track high      = run.track;
  high.hysteresis = 7;
  run.write(high, kHysteresis, kLeadGaps, true);
  run.excused_from = b.now();
  run.excused_to   = INT64_MAX;
  run.stretch      = Stretch();
  Track back       = high;
  back.hysteresis  = 2;
  run.write(back, kHysteresis, kDirectedHold, true);
  const int64_t lowered = b.now();
  run.excused_to        = b.refs.back() + int64_t(kDirectedWait) * b.h.timing().trefi;
  run.hold(kDirectedWait);
  const Stretch directed = run.stretch;
  for (int kind = 0; kind < kKinds; ++kind) {
    b.h.note("%s: HYSTERESIS 7 for %d gaps then 2 at clock %lld: largest %s error %.2f (lane %d, "
             "clock %lld) from the raise to %d gaps after",
             test, kDirectedHold, static_cast<long long>(lowered), kKindName[kind],
             directed.worst[kind], directed.lane[kind],
             static_cast<long long>(directed.clock[kind]), kDirectedWait);
  }

  // --------------------------------------------------------------------------
  // Episodes
  // --------------------------------------------------------------------------
  // Every kind once in a shuffled round, round after round, while a whole
  // episode of the longest kind still fits in the run
  const int64_t longest = 24 * static_cast<int64_t>(b.h.timing().trefi);
  std::array<int, 6> order = {0, 1, 2, 3, 4, 5};
  int                rounds = 0;
  while (b.now() + longest < end) {
    std::shuffle(order.begin(), order.end(), b.rng);
    for (int episode : order) {
      if (b.now() + longest >= end) break;
      switch (episode) {
        case 0: run.hysteresis_high(); break;
        case 1: run.hysteresis_low(); break;
        case 2: run.margin(); break;
        case 3: run.floor(); break;
        case 4: run.range(); break;
        default: run.enable(); break;
      }
    }
    ++rounds;
  }
  run.advance_to(end);
  run.checking = false;
  end_traffic(b);

  // --------------------------------------------------------------------------
  // Figures
  // --------------------------------------------------------------------------
  int lowered_count[kFields] = {}, raised_count[kFields] = {};
  int placed[kPlaces][kGapKinds] = {};
  int verify_gaps = 0, pending_gaps = 0;
  for (const Change& change : run.changes) {
    (change.raised ? raised_count : lowered_count)[change.field]++;
    int        place = kBetween;
    const Gap* gap   = nullptr;
    run.classify(change, place, gap);
    if (gap) placed[place][ConfigRun::gap_kind(*gap)]++;
    verify_gaps += gap && gap->after_swap;
    pending_gaps += gap && gap->pending;
  }
  for (int field = 0; field < kFields; ++field) {
    b.h.note("%s: %s %s %d times, %s %d times", test, kFieldName[field], kDownName[field],
             lowered_count[field], kUpName[field], raised_count[field]);
  }
  for (int place = 0; place < kPlaces; ++place) {
    b.h.note("%s: changes %s gaps: %d %s, %d %s, %d %s", test, kPlaceName[place],
             placed[place][kReceiveGap], kGapKindName[kReceiveGap], placed[place][kWriteGap],
             kGapKindName[kWriteGap], placed[place][kIdleGap], kGapKindName[kIdleGap]);
  }
  b.h.note("%s: %zu changes in %d rounds, %d at a gap verifying a swap, %d at a gap opened with "
           "a request pending, ENABLE clear for at most %lld clocks",
           test, run.changes.size(), rounds, verify_gaps, pending_gaps,
           static_cast<long long>(run.longest_off));
  b.h.note("%s: first swaps after a change stepped %d settings toward the centre and %d away",
           test, run.steps_toward, run.steps_away);
  for (int kind = 0; kind < kKinds; ++kind) {
    b.h.note("%s: largest %s error on the AFE codes %.2f (lane %d, clock %lld), %llu clocks over "
             "%.0f",
             test, kKindName[kind], run.per_clock.worst[kind], run.per_clock.worst_lane[kind],
             static_cast<long long>(run.per_clock.worst_clock[kind]),
             static_cast<unsigned long long>(run.per_clock.over[kind]), kTrackLimit);
  }

  // --------------------------------------------------------------------------
  // Checks
  // --------------------------------------------------------------------------
  report(b, run.sampled, before, test);
  b.h.check(run.per_clock.over_total() == 0, "%s: %d excursions, %llu lane codes in all, over "
            "%.0f from the centre on the AFE ports", test, run.excursions,
            static_cast<unsigned long long>(run.per_clock.over_total()), kTrackLimit);
  b.h.check(run.bad_steps == 0, "%s: %d steps left a setting over %.0f from its centre and "
            "further from it", test, run.bad_steps, kTrackLimit);
  b.h.check(run.longest_off <= kOffMost, "%s: ENABLE clear for %lld clocks, planned at most %lld",
            test, static_cast<long long>(run.longest_off), static_cast<long long>(kOffMost));
  for (int field = 0; field < kFields; ++field) {
    b.h.check(lowered_count[field] >= 2 && raised_count[field] >= 2,
              "%s: %s %s %d and %s %d times, planned at least twice each", test,
              kFieldName[field], kDownName[field], lowered_count[field], kUpName[field],
              raised_count[field]);
  }
  for (int place = kBefore; place <= kAfter; ++place) {
    b.h.check(placed[place][kReceiveGap] > 0 && placed[place][kWriteGap] > 0,
              "%s: no change %s a receive gap or a write gap", test, kPlaceName[place]);
  }
  check_quiet_irq(b, test);
  b.h.finish();
  return b.h.errors();
}

}  // namespace

const std::vector<TestInfo>& cfg_tests() {
  static const std::vector<TestInfo> list = {
      {"track_config_change", test_track_config_change, false},
  };
  return list;
}

}  // namespace pk

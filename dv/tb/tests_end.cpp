// ============================================================================
// tests_end.cpp : tracking into the ends of the setting ranges
// ============================================================================
#include <algorithm>
#include <array>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <random>
#include <vector>

#include "Vpk_slice.h"
#include "ctrl.h"
#include "harness.h"
#include "pk_regs.h"
#include "tests.h"
#include "track.h"

namespace pk {

const std::vector<TestInfo>& end_tests();

namespace {

using namespace trk;

constexpr double  kEndNoise   = 1.66;    // LSB at the slicers
constexpr double  kEndOffset  = 35.5;    // slicer offset that puts a centre 3.5 codes from an end
constexpr double  kCalmOffset = 10.0;    // largest offset of every other slicer
constexpr double  kPhaseStart = 4.5;     // steps from the end to a phase centre at the start
constexpr double  kPastEnd    = 1.0;     // steps or codes past the end before the run ends
constexpr double  kOccupancy  = 0.5;
constexpr int64_t kFlagTail   = 8192;    // clocks run after every centre is past its end
constexpr int64_t kRunLimit   = 160000;
constexpr double  kInwardMove = 10.0;    // codes or steps each named centre moves back
constexpr int64_t kInwardLimit = 240000;

const int kTopCode[kKinds] = {5183, 1023, 127, 127};

// ============================================================================
// Settings that run into an end
// ============================================================================
struct EndSetting {
  int     kind;
  int     lane;
  bool    high;             // the end at the top of the range, else 0
  int64_t flag_seen = -1;   // first sample with its LANE_LIMIT bit
  int64_t reached   = -1;   // first sample with live at the end
  int     live      = 0;
  int     restored  = -1;   // restore value, the centre when negative

  int end() const { return high ? kTopCode[kind] : 0; }
};

double raw_centre(Bench& b, int kind, int lane) {
  Channel& ch = channel(b);
  switch (kind) {
    case kRead: return ch.read_phase_centre(lane, b.h.timing().rl, b.h.restored_gate());
    case kWrite: return ch.write_phase_centre(lane);
    case kUpper: return ch.upper_centre(lane);
    default: return ch.lower_centre(lane);
  }
}

// Distance of a centre beyond its end, negative while still inside
double past_end(Bench& b, const EndSetting& end) {
  double centre = raw_centre(b, end.kind, end.lane);
  return end.high ? centre - end.end() : -centre;
}

int read_live(Bench& b, int kind, int lane) {
  if (kind == kWrite) return static_cast<int>(PK_LN_TX_PHASE(apb(b).lane_rd(lane, PK_LN_LIVE_TX)));
  uint32_t live = apb(b).lane_rd(lane, PK_LN_LIVE_RX);
  if (kind == kRead) return static_cast<int>(PK_LN_RX_PHASE(live));
  return static_cast<int>(kind == kUpper ? PK_LN_RX_UPPER(live) : PK_LN_RX_LOWER(live));
}

uint32_t lane_mask(const std::vector<EndSetting>& ends) {
  uint32_t mask = 0;
  for (const EndSetting& end : ends) mask |= 1u << end.lane;
  return mask;
}

// ============================================================================
// Channel set-up
// ============================================================================
// Every slicer not named keeps within kCalmOffset, so that no other lane
// comes near an end of the DAC range and a stray limit flag shows.
void calm_offsets(Bench& b, const std::vector<EndSetting>& ends) {
  Channel&                               ch = channel(b);
  std::uniform_real_distribution<double> offset(-kCalmOffset, kCalmOffset);
  for (int lane = 0; lane < kRxLanes; ++lane) {
    double upper = offset(b.rng), lower = offset(b.rng);
    for (const EndSetting& end : ends) {
      if (end.lane != lane) continue;
      if (end.kind == kUpper) upper = ch.upper_offset(lane);
      if (end.kind == kLower) lower = ch.lower_offset(lane);
    }
    ch.set_offsets(lane, upper, lower);
  }
}

// Slicer offsets of the reported case: upper eye centred 3.5 codes below 127
// on one lane, lower eye 4.5 codes above 0 on another
std::vector<EndSetting> threshold_ends(Bench& b) {
  Channel&      ch    = channel(b);
  constexpr int upper = 7, lower = 2;
  ch.set_noise(kEndNoise);
  ch.set_offsets(upper, -kEndOffset, ch.lower_offset(upper));
  ch.set_offsets(lower, ch.upper_offset(lower), kEndOffset);
  std::vector<EndSetting> ends = {{kUpper, upper, true}, {kLower, lower, false}};
  calm_offsets(b, ends);
  return ends;
}

// Skews that put lane 5's read eye and lane 11's write eye `inside` steps
// from an end of their range, and every other read eye at least one UI
// from it
std::vector<EndSetting> phase_ends(Bench& b, bool high, int gate, double inside = kPhaseStart) {
  Channel&  ch         = channel(b);
  const int read_lane  = 5;
  const int write_lane = 11;

  std::uniform_real_distribution<double> skew(1.0, 3.5);
  for (int lane = 0; lane < kRxLanes; ++lane) ch.set_rx_skew(lane, high ? -skew(b.rng) : skew(b.rng));
  ch.set_rx_skew(read_lane, 0.0);
  ch.set_tx_skew(write_lane, 0.0);
  double read_target  = high ? kTopCode[kRead] - inside : inside;
  double write_target = high ? kTopCode[kWrite] - inside : inside;
  ch.set_rx_skew(read_lane,
                 (read_target - ch.read_phase_centre(read_lane, b.h.timing().rl, gate)) / kPiSteps);
  ch.set_tx_skew(write_lane, (ch.write_phase_centre(write_lane) - write_target) / kPiSteps);
  return {{kRead, read_lane, high}, {kWrite, write_lane, high}};
}

// ----------------------------------------------------------------------------
// Edges a training sweep measures
// ----------------------------------------------------------------------------
// A sweep point passes with no error in its bursts, which the published eye
// at its contour stands for. The passing run stops at the end of the range.
struct Run {
  int first;
  int last;
};

Run passing(double low, double high, int top) {
  int first = static_cast<int>(std::ceil(low - 1e-9));
  int last  = static_cast<int>(std::floor(high + 1e-9));
  return {std::max(0, std::min(top, first)), std::max(0, std::min(top, last))};
}

void write_sweep_edges(Bench& b, int gate) {
  Channel& ch = channel(b);
  const int rl = b.h.timing().rl;
  for (int lane = 0; lane < kRxLanes; ++lane) {
    const LaneEye& eye   = ch.rx_eye(lane);
    double         phase = ch.read_phase_centre(lane, rl, gate);
    Run read  = passing(phase + kPiSteps * (eye.left_ui - eye.centre_ui),
                        phase + kPiSteps * (eye.right_ui - eye.centre_ui), kTopCode[kRead]);
    Run upper = passing(eye.upper_low, eye.upper_high, kTopCode[kUpper]);
    Run lower = passing(eye.lower_low, eye.lower_high, kTopCode[kLower]);
    apb(b).lane_wr(lane, PK_LN_EDGE_RX, PK_LN_EDGE_RX_V(read.first, read.last));
    apb(b).lane_wr(lane, PK_LN_EDGE_THR,
                   PK_LN_EDGE_THR_V(upper.first, upper.last, lower.first, lower.last));
    if (lane >= kTxLanes) continue;

    // A later sample instant is a smaller write phase
    const LaneEye& tx    = ch.tx_eye(lane);
    double         write = ch.write_phase_centre(lane);
    Run run = passing(write - kPiSteps * (tx.right_ui - tx.centre_ui),
                      write + kPiSteps * (tx.centre_ui - tx.left_ui), kTopCode[kWrite]);
    apb(b).lane_wr(lane, PK_LN_EDGE_TX, PK_LN_EDGE_TX_V(run.first, run.last));
  }
}

void restore_with_edges(Bench& b, int gate, const char* test,
                        const std::vector<EndSetting>& ends = {}) {
  b.h.reset();
  b.h.program_timing();
  apb(b).wr(PK_REG_IRQ_ENABLE, kIrqAll);
  write_sweep_edges(b, gate);

  std::array<LaneRestore, kRxLanes> lanes = b.h.analytic_restore(gate);
  for (const EndSetting& end : ends) {
    if (end.restored < 0) continue;
    LaneRestore& lane = lanes[end.lane];
    switch (end.kind) {
      case kRead: lane.read_phase = end.restored; break;
      case kWrite: lane.write_phase = end.restored; break;
      case kUpper: lane.upper = end.restored; break;
      default: lane.lower = end.restored; break;
    }
  }
  b.h.restore(lanes, gate);
  b.h.check(apb(b).rd(PK_REG_TRACK) == 0x00402035u, "%s: TRACK 0x%08x after the restore", test,
            apb(b).rd(PK_REG_TRACK));
}

// The edge register of every named setting must stop at its end, or the
// run would not test a cut eye
void check_cut_edges(Bench& b, const std::vector<EndSetting>& ends, const char* when,
                     const char* test) {
  for (const EndSetting& end : ends) {
    uint32_t edges = 0;
    if (end.kind == kRead) edges = apb(b).lane_rd(end.lane, PK_LN_EDGE_RX);
    if (end.kind == kWrite) edges = apb(b).lane_rd(end.lane, PK_LN_EDGE_TX);
    if (end.kind == kUpper) edges = apb(b).lane_rd(end.lane, PK_LN_EDGE_THR) & 0x7F7Fu;
    if (end.kind == kLower) edges = apb(b).lane_rd(end.lane, PK_LN_EDGE_THR) >> 16;
    bool     wide  = end.kind == kRead || end.kind == kWrite;
    uint32_t field = wide ? 0x1FFFu : 0x7Fu;
    int      first = static_cast<int>(edges & field);
    int      last  = static_cast<int>((edges >> (wide ? 16 : 8)) & field);
    b.h.note("%s: %s, lane %d %s live %d, centre %.2f, edges %d..%d", test, when, end.lane,
             kKindName[end.kind], read_live(b, end.kind, end.lane),
             raw_centre(b, end.kind, end.lane), first, last);
    b.h.check((end.high ? last : first) == end.end(),
              "%s: lane %d %s edges %d..%d do not reach the end at %d", test, end.lane,
              kKindName[end.kind], first, last, end.end());
  }
}

// ----------------------------------------------------------------------------
// Drift
// ----------------------------------------------------------------------------
// Every other lane drifts as in track_drift. A named setting drifts toward
// or away from its end without reversal, and the other parameters of its lane keep one
// direction, thresholds toward the middle of the range.
void drift_to_ends(Bench& b, const std::vector<EndSetting>& ends, int sense = 1,
                   int64_t clocks = kRunLimit) {
  Channel& ch      = channel(b);
  uint32_t keep_rx = 0, keep_tx = 0;
  for (const EndSetting& end : ends) {
    if (end.kind == kWrite) keep_tx |= 1u << end.lane;
    else keep_rx |= 1u << end.lane;
  }
  plan_drift(b, clocks, keep_rx, keep_tx);

  for (int lane = 0; lane < kRxLanes; ++lane) {
    if (!((keep_rx >> lane) & 1u)) continue;
    ch.set_drift_direction(DriftKind::RxTiming, lane, (b.rng() & 1) ? 1 : -1);
    ch.set_drift_direction(DriftKind::Upper, lane, ch.upper_centre(lane) < 64.0 ? -1 : 1);
    ch.set_drift_direction(DriftKind::Lower, lane, ch.lower_centre(lane) < 64.0 ? -1 : 1);
    for (DriftKind kind : {DriftKind::RxTiming, DriftKind::Upper, DriftKind::Lower}) {
      ch.reverse_drift_at(kind, lane, -1);
    }
  }
  for (int lane = 0; lane < kTxLanes; ++lane) {
    if (!((keep_tx >> lane) & 1u)) continue;
    ch.set_drift_direction(DriftKind::TxTiming, lane, (b.rng() & 1) ? 1 : -1);
    ch.reverse_drift_at(DriftKind::TxTiming, lane, -1);
  }

  // A read centre moves with the skew, a write centre against it, and a
  // threshold centre against its slicer offset. A negative sense drifts
  // away from the end.
  for (const EndSetting& end : ends) {
    int toward = (end.high ? 1 : -1) * sense;
    switch (end.kind) {
      case kRead: ch.set_drift_direction(DriftKind::RxTiming, end.lane, toward); break;
      case kWrite: ch.set_drift_direction(DriftKind::TxTiming, end.lane, -toward); break;
      case kUpper: ch.set_drift_direction(DriftKind::Upper, end.lane, -toward); break;
      default: ch.set_drift_direction(DriftKind::Lower, end.lane, -toward); break;
    }
  }
}

// ============================================================================
// Tracking run
// ============================================================================
// Every setting of every lane against its centre clipped to the range
void sample_clipped(Bench& b, Figures& f, const char* test) {
  for (int lane = 0; lane < kRxLanes; ++lane) {
    uint32_t rx   = apb(b).lane_rd(lane, PK_LN_LIVE_RX);
    int      live[kKinds] = {static_cast<int>(PK_LN_RX_PHASE(rx)), 0,
                             static_cast<int>(PK_LN_RX_UPPER(rx)),
                             static_cast<int>(PK_LN_RX_LOWER(rx))};
    if (lane < kTxLanes) {
      live[kWrite] = static_cast<int>(PK_LN_TX_PHASE(apb(b).lane_rd(lane, PK_LN_LIVE_TX)));
    }
    for (int kind = 0; kind < kKinds; ++kind) {
      if (kind == kWrite && lane >= kTxLanes) continue;
      double centre = std::max(0.0, std::min(double(kTopCode[kind]), raw_centre(b, kind, lane)));
      record(b, f, kind, lane, live[kind], centre, true, test);
    }
  }
  ++f.samples;
}

struct EndResult {
  Figures  figures;
  int64_t  past_at     = -1;  // every centre a code or step past its end
  int64_t  stray_at    = -1;
  uint32_t stray_lanes = 0;
};

// Traffic at half the clocks, a sample every 1,000 clocks and after every
// swap, until every named centre is past its end and kFlagTail clocks more
EndResult run_to_ends(Bench& b, std::vector<EndSetting>& ends, const char* test) {
  EndResult   r;
  Controller& ctrl      = b.h.ctrl();
  ctrl.config().occupancy = kOccupancy;
  ctrl.config().traffic   = true;
  b.h.set_watchdog(kRunLimit + 200000);
  const int64_t start = b.now();
  const uint32_t named = lane_mask(ends);

  while (b.now() < start + kRunLimit) {
    uint64_t swaps = b.h.update_swaps();
    int64_t  next  = b.now() + kSampleEvery;
    b.h.run_until([&] { return b.h.update_swaps() != swaps || b.now() >= next; },
                  static_cast<uint64_t>(kSampleEvery));
    sample_clipped(b, r.figures, test);

    uint32_t flags = apb(b).rd(PK_REG_LANE_LIMIT);
    for (EndSetting& end : ends) {
      end.live = read_live(b, end.kind, end.lane);
      if (end.flag_seen < 0 && ((flags >> end.lane) & 1u)) end.flag_seen = b.now();
      if (end.reached < 0 && end.live == end.end()) end.reached = b.now();
    }
    if (r.stray_at < 0 && (flags & ~named)) {
      r.stray_at    = b.now();
      r.stray_lanes = flags & ~named;
    }

    bool past = true;
    for (const EndSetting& end : ends) past &= past_end(b, end) >= kPastEnd;
    if (past && r.past_at < 0) r.past_at = b.now();
    if (r.past_at >= 0 && b.now() >= r.past_at + kFlagTail) break;
  }
  end_traffic(b);
  return r;
}

// Requirement 2 against the clipped centres, and no data lost or corrupted
void judge_traffic(Bench& b, const Figures& f, const Counts& before, const char* test) {
  Controller& ctrl = b.h.ctrl();
  Counts      now  = b.counts();

  uint64_t reads     = now.reads - before.reads;
  uint64_t returned  = (now.checked - before.checked) + (now.unchecked - before.unchecked);
  uint64_t writes    = now.writes - before.writes;
  uint64_t stored    = now.dram_writes - before.dram_writes;
  uint64_t swaps     = now.swaps - before.swaps;
  uint64_t withdrawn = now.withdrawn - before.withdrawn;
  double   occupancy =
      double(now.busy - before.busy) / double(std::max<uint64_t>(1, now.owned - before.owned));
  b.h.note("%s: %llu samples, %llu swaps, %llu withdrawn, %llu RD (%llu checked), %llu WR, "
           "occupancy %.2f",
           test, static_cast<unsigned long long>(f.samples),
           static_cast<unsigned long long>(swaps), static_cast<unsigned long long>(withdrawn),
           static_cast<unsigned long long>(reads),
           static_cast<unsigned long long>(now.checked - before.checked),
           static_cast<unsigned long long>(writes), occupancy);

  // Requirement 2 against the clipped centres
  b.h.check(f.over_total() == 0, "%s: %llu settings over %.0f from the clipped centre", test,
            static_cast<unsigned long long>(f.over_total()), kTrackLimit);
  b.h.check(swaps > 0, "%s: no tracking swap", test);

  // No data lost or corrupted
  b.h.check(reads == returned, "%s: %llu of %llu reads returned no data", test,
            static_cast<unsigned long long>(reads - returned),
            static_cast<unsigned long long>(reads));
  b.h.check(writes == stored, "%s: %llu of %llu writes never reached the DRAM", test,
            static_cast<unsigned long long>(writes - stored),
            static_cast<unsigned long long>(writes));
  b.h.check(now.checked - before.checked > reads / 2, "%s: only %llu of %llu reads checked", test,
            static_cast<unsigned long long>(now.checked - before.checked),
            static_cast<unsigned long long>(reads));
  b.h.check(ctrl.mismatches() == 0, "%s: %llu reads differ from the written data", test,
            static_cast<unsigned long long>(ctrl.mismatches()));
  b.h.check(occupancy > 0.4 && occupancy < 0.6, "%s: occupancy %.2f, programmed %.2f", test,
            occupancy, kOccupancy);
}

// Tracking error, data, flags and interrupts of one run
void judge_ends(Bench& b, const EndResult& r, const std::vector<EndSetting>& ends,
                const Counts& before, const char* test) {
  const Figures& f = r.figures;

  for (const EndSetting& end : ends) {
    b.h.note("%s: lane %d %s live %d, centre %.2f, end %d reached at %lld, limit flag from %lld",
             test, end.lane, kKindName[end.kind], end.live, raw_centre(b, end.kind, end.lane),
             end.end(), static_cast<long long>(end.reached),
             static_cast<long long>(end.flag_seen));
  }
  for (int kind = 0; kind < kKinds; ++kind) {
    b.h.note("%s: largest %s error %.2f (lane %d, clock %lld), %llu samples over %.0f", test,
             kKindName[kind], f.worst[kind], f.worst_lane[kind],
             static_cast<long long>(f.worst_clock[kind]),
             static_cast<unsigned long long>(f.over[kind]), kTrackLimit);
  }

  b.h.check(r.past_at >= 0, "%s: the centres were not %.0f past their ends within %lld clocks",
            test, kPastEnd, static_cast<long long>(kRunLimit));
  judge_traffic(b, f, before, test);

  // Limit flags of the named lanes and no other
  uint32_t limit = apb(b).rd(PK_REG_LANE_LIMIT);
  for (const EndSetting& end : ends) {
    uint32_t stat = apb(b).lane_rd(end.lane, PK_LN_LANE_STAT);
    b.h.check(((limit >> end.lane) & 1u) && (stat & PK_LN_STAT_LIMIT),
              "%s: lane %d %s at %d with its centre %.2f past the end, LANE_LIMIT 0x%05x, "
              "LANE_STAT 0x%03x",
              test, end.lane, kKindName[end.kind], end.live, past_end(b, end), limit, stat);
  }
  b.h.check(r.stray_at < 0, "%s: LANE_LIMIT named lanes 0x%05x, far from the range ends, at %lld",
            test, r.stray_lanes, static_cast<long long>(r.stray_at));

  // LIMIT alone enabled, so that irq shows that cause
  uint32_t irq = apb(b).rd(PK_REG_IRQ_STATUS);
  apb(b).wr(PK_REG_IRQ_ENABLE, PK_IRQ_LIMIT);
  b.h.run(2);
  b.h.check((irq & PK_IRQ_LIMIT) && b.h.irq(), "%s: IRQ_STATUS 0x%03x, irq %d with LIMIT enabled",
            test, irq, b.h.irq() ? 1 : 0);
  apb(b).wr(PK_REG_IRQ_ENABLE, kIrqAll);

  uint32_t proto = apb(b).rd(PK_REG_PROTO);
  uint32_t wrong = PK_IRQ_PROTO | PK_IRQ_UPD_TIMEOUT | PK_IRQ_UPD_DEADLINE | PK_IRQ_ALARM |
                   PK_IRQ_ESCALATION;
  b.h.check(proto == 0 && (irq & wrong) == 0, "%s: PROTO 0x%x, IRQ_STATUS 0x%03x", test, proto,
            irq);
}

int drift_and_judge_ends(Bench& b, std::vector<EndSetting>& ends, const char* test) {
  drift_to_ends(b, ends);
  Counts    before = b.counts();
  EndResult r      = run_to_ends(b, ends, test);
  judge_ends(b, r, ends, before, test);
  b.h.finish();
  return b.h.errors();
}

// ============================================================================
// track_range_end
// ============================================================================
// Restore with the thresholds at their centres and the edges that a sweep
// measures, cut at the ends of the DAC range, then drift past the ends.
int test_track_range_end(const TestArgs& args) {
  const char*             test = "track_range_end";
  Bench                   b(args);
  std::vector<EndSetting> ends = threshold_ends(b);
  restore_with_edges(b, b.h.default_gate(), test);
  check_cut_edges(b, ends, "restored", test);
  return drift_and_judge_ends(b, ends, test);
}

// ============================================================================
// track_end_phase
// ============================================================================
// A read eye and a write eye cut by an end of their phase range. Seed 1 puts
// both at phase 0, with the gate at RL + 6, and seed 2 at the top codes
// 5,183 and 1,023, with the gate at RL + 4. Every other read eye keeps at
// least one UI from the end.
int test_track_end_phase(const TestArgs& args) {
  const char* test = "track_end_phase";
  Bench       b(args);
  const bool  high = args.seed % 2 == 0;
  const int   gate = b.h.timing().rl + (high ? 4 : 6);
  calm_offsets(b, {});
  std::vector<EndSetting> ends = phase_ends(b, high, gate);
  restore_with_edges(b, gate, test);
  check_cut_edges(b, ends, "restored", test);
  return drift_and_judge_ends(b, ends, test);
}

// ============================================================================
// track_end_trained
// ============================================================================
// The slicer offsets of track_range_end, brought up by a training whose
// sweeps stop at the range ends
int test_track_end_trained(const TestArgs& args) {
  const char*             test = "track_end_trained";
  Bench                   b(args);
  std::vector<EndSetting> ends = threshold_ends(b);
  if (!bring_up(b, kDefault, test)) return b.h.errors();
  check_cut_edges(b, ends, "trained", test);
  uint32_t pass = apb(b).rd(PK_REG_LANE_PASS);
  b.h.check(pass == kAllRx, "%s: LANE_PASS 0x%05x after training", test, pass);
  return drift_and_judge_ends(b, ends, test);
}

// ============================================================================
// track_end_inward
// ============================================================================
// Nearest approach of a lane's settings to an end, and its limit flag
struct LaneLimit {
  int     nearest   = 1 << 13;  // codes or steps, live or shadow
  bool    wide      = false;    // D past both ends at a sample
  int64_t flag_seen = -1;
  int64_t flag_lost = -1;
  bool    caused    = false;    // a cause stood before the flag was seen
};

struct InwardResult {
  Figures                         figures;
  int64_t                         moved_at = -1;
  int64_t                         irq_at   = -1;
  int64_t                         alarm_at = -1;
  uint32_t                        alarms   = 0;
  std::array<LaneLimit, kRxLanes> lanes;
  std::vector<int>                first_live;
  std::vector<int64_t>            first_over;  // named setting over 3 from its centre
};

struct Edges {
  int first[kKinds] = {};
  int last[kKinds]  = {};
};

Edges read_edges(Bench& b, int lane) {
  Edges    e;
  uint32_t rx  = apb(b).lane_rd(lane, PK_LN_EDGE_RX);
  uint32_t thr = apb(b).lane_rd(lane, PK_LN_EDGE_THR);
  e.first[kRead]  = static_cast<int>(rx & 0x1FFFu);
  e.last[kRead]   = static_cast<int>((rx >> 16) & 0x1FFFu);
  e.first[kUpper] = static_cast<int>(thr & 0x7Fu);
  e.last[kUpper]  = static_cast<int>((thr >> 8) & 0x7Fu);
  e.first[kLower] = static_cast<int>((thr >> 16) & 0x7Fu);
  e.last[kLower]  = static_cast<int>((thr >> 24) & 0x7Fu);
  if (lane < kTxLanes) {
    uint32_t tx     = apb(b).lane_rd(lane, PK_LN_EDGE_TX);
    e.first[kWrite] = static_cast<int>(tx & 0x3FFu);
    e.last[kWrite]  = static_cast<int>((tx >> 16) & 0x3FFu);
  }
  return e;
}

// Largest probe distance the D_MARGIN rule allows at this live setting. The
// width is taken as last - first + 1, the wider of the two readings.
int probe_distance(const Edges& e, int kind, int live, int margin) {
  int first = e.first[kind], last = e.last[kind], top = kTopCode[kind];
  int d     = (last - first + 2) / 2 + margin;
  if ((first == 0) != (last == top)) {
    int other = first == 0 ? last : first;
    d         = std::max(d, std::abs(live - other) + margin);
  }
  return d;
}

void read_settings(Bench& b, int lane, uint16_t rx_reg, uint16_t tx_reg, int* value) {
  uint32_t rx  = apb(b).lane_rd(lane, rx_reg);
  value[kRead]  = static_cast<int>(PK_LN_RX_PHASE(rx));
  value[kUpper] = static_cast<int>(PK_LN_RX_UPPER(rx));
  value[kLower] = static_cast<int>(PK_LN_RX_LOWER(rx));
  value[kWrite] = lane < kTxLanes ? static_cast<int>(PK_LN_TX_PHASE(apb(b).lane_rd(lane, tx_reg)))
                                  : -1;
}

// Same traffic and samples as run_to_ends, until every named centre has
// moved kInwardMove back from its end
InwardResult run_inward(Bench& b, std::vector<EndSetting>& ends, int floor, int margin,
                        const char* test) {
  InwardResult r;
  Controller&  ctrl       = b.h.ctrl();
  ctrl.config().occupancy = kOccupancy;
  ctrl.config().traffic   = true;
  b.h.set_watchdog(kInwardLimit + 200000);

  std::array<Edges, kRxLanes> edges;
  for (int lane = 0; lane < kRxLanes; ++lane) edges[lane] = read_edges(b, lane);
  std::vector<double> start;
  for (const EndSetting& end : ends) {
    start.push_back(past_end(b, end));
    r.first_live.push_back(read_live(b, end.kind, end.lane));
    r.first_over.push_back(-1);
  }
  const int64_t first = b.now();

  while (b.now() < first + kInwardLimit) {
    uint64_t swaps = b.h.update_swaps();
    int64_t  next  = b.now() + kSampleEvery;
    b.h.run_until([&] { return b.h.update_swaps() != swaps || b.now() >= next; },
                  static_cast<uint64_t>(kSampleEvery));

    // A retrain moves the gate and every setting, so the run stops at the
    // alarm that requests it and the samples before it are judged
    uint32_t irq     = apb(b).rd(PK_REG_IRQ_STATUS);
    uint32_t retrain = (apb(b).rd(PK_REG_STATUS) >> 9) & 3u;
    if ((irq & PK_IRQ_ALARM) || retrain != 0) {
      r.alarm_at = b.now();
      r.alarms   = apb(b).rd(PK_REG_ALARMS);
      break;
    }
    sample_clipped(b, r.figures, test);

    // Causes of a limit flag, judged before the flags are read
    for (int lane = 0; lane < kRxLanes; ++lane) {
      LaneLimit& limit = r.lanes[lane];
      int        live[kKinds], shadow[kKinds];
      read_settings(b, lane, PK_LN_LIVE_RX, PK_LN_LIVE_TX, live);
      read_settings(b, lane, PK_LN_SHADOW_RX, PK_LN_SHADOW_TX, shadow);
      for (int kind = 0; kind < kKinds; ++kind) {
        if (kind == kWrite && lane >= kTxLanes) continue;
        int top = kTopCode[kind];
        for (int value : {live[kind], shadow[kind]}) {
          limit.nearest = std::min(limit.nearest, std::min(value, top - value));
        }
        int d = probe_distance(edges[lane], kind, live[kind], margin);
        if (live[kind] - d < 0 && live[kind] + d > top) limit.wide = true;
      }
    }

    uint32_t flags = apb(b).rd(PK_REG_LANE_LIMIT);
    for (int lane = 0; lane < kRxLanes; ++lane) {
      LaneLimit& limit = r.lanes[lane];
      bool       set   = (flags >> lane) & 1u;
      if (set && limit.flag_seen < 0) {
        limit.flag_seen = b.now();
        limit.caused    = limit.nearest < floor || limit.wide;
      }
      if (!set && limit.flag_seen >= 0 && limit.flag_lost < 0) limit.flag_lost = b.now();
    }
    if (r.irq_at < 0 && (irq & PK_IRQ_LIMIT)) r.irq_at = b.now();

    bool moved = true;
    for (size_t i = 0; i < ends.size(); ++i) {
      EndSetting& end = ends[i];
      end.live        = read_live(b, end.kind, end.lane);
      moved &= start[i] - past_end(b, end) >= kInwardMove;
      double centre =
          std::max(0.0, std::min(double(kTopCode[end.kind]), raw_centre(b, end.kind, end.lane)));
      if (r.first_over[i] < 0 && std::fabs(end.live - centre) > kTrackLimit + 1e-9) {
        r.first_over[i] = b.now();
      }
    }
    if (moved) {
      r.moved_at = b.now();
      break;
    }
  }
  end_traffic(b);
  return r;
}

// Requirement 2, data, and the limit flags of section 9.5. A flag needs a
// setting closer than D_FLOOR to an end or a D past both ends, and nothing
// but a reset clears it.
void judge_inward(Bench& b, const InwardResult& r, const std::vector<EndSetting>& ends,
                  const Counts& before, int floor, const char* test) {
  const Figures& f = r.figures;

  for (size_t i = 0; i < ends.size(); ++i) {
    const EndSetting& end   = ends[i];
    const LaneLimit&  limit = r.lanes[end.lane];
    b.h.note("%s: lane %d %s live %d to %d, centre now %.2f, over 3 from %lld, %d from the end at "
             "nearest, limit flag from %lld",
             test, end.lane, kKindName[end.kind], r.first_live[i], end.live,
             raw_centre(b, end.kind, end.lane), static_cast<long long>(r.first_over[i]),
             limit.nearest, static_cast<long long>(limit.flag_seen));
  }
  for (int kind = 0; kind < kKinds; ++kind) {
    b.h.note("%s: largest %s error %.2f (lane %d, clock %lld), %llu samples over %.0f", test,
             kKindName[kind], f.worst[kind], f.worst_lane[kind],
             static_cast<long long>(f.worst_clock[kind]),
             static_cast<unsigned long long>(f.over[kind]), kTrackLimit);
  }

  b.h.check(r.alarm_at < 0, "%s: monitor alarm or retrain by clock %lld, ALARMS 0x%05x", test,
            static_cast<long long>(r.alarm_at), r.alarms);
  b.h.check(r.alarm_at >= 0 || r.moved_at >= 0,
            "%s: the centres did not move %.0f back from their ends within %lld clocks", test,
            kInwardMove, static_cast<long long>(kInwardLimit));
  judge_traffic(b, f, before, test);

  // Limit flags
  uint32_t limit_reg = apb(b).rd(PK_REG_LANE_LIMIT);
  bool     any_flag  = false;
  for (int lane = 0; lane < kRxLanes; ++lane) {
    const LaneLimit& limit = r.lanes[lane];
    any_flag |= limit.flag_seen >= 0;
    b.h.check(limit.flag_seen < 0 || limit.caused,
              "%s: lane %d limit flag at %lld with its settings %d or more from the ends and D "
              "inside the range, D_FLOOR %d",
              test, lane, static_cast<long long>(limit.flag_seen), limit.nearest, floor);
    b.h.check(limit.flag_lost < 0,
              "%s: lane %d limit flag set at %lld and clear at %lld with no reset", test, lane,
              static_cast<long long>(limit.flag_seen), static_cast<long long>(limit.flag_lost));
    uint32_t stat = apb(b).lane_rd(lane, PK_LN_LANE_STAT);
    b.h.check(bool(stat & PK_LN_STAT_LIMIT) == bool((limit_reg >> lane) & 1u),
              "%s: lane %d LANE_STAT 0x%03x against LANE_LIMIT 0x%05x", test, lane, stat,
              limit_reg);
  }

  // LIMIT in IRQ_STATUS exactly when a flag was raised
  uint32_t irq = apb(b).rd(PK_REG_IRQ_STATUS);
  b.h.note("%s: LANE_LIMIT 0x%05x, IRQ_STATUS 0x%03x, LIMIT first seen at %lld", test, limit_reg,
           irq, static_cast<long long>(r.irq_at));
  b.h.check(bool(irq & PK_IRQ_LIMIT) == any_flag,
            "%s: IRQ_STATUS 0x%03x with %s limit flag seen", test, irq, any_flag ? "a" : "no");

  uint32_t proto = apb(b).rd(PK_REG_PROTO);
  uint32_t wrong = PK_IRQ_PROTO | PK_IRQ_UPD_TIMEOUT | PK_IRQ_UPD_DEADLINE | PK_IRQ_ALARM |
                   PK_IRQ_ESCALATION;
  b.h.check(proto == 0 && (irq & wrong) == 0, "%s: PROTO 0x%x, IRQ_STATUS 0x%03x", test, proto,
            irq);
}

// Eyes cut by a range end, restored at their centres, drift back toward the
// middle of the range. Seed 1 holds both thresholds of track_range_end and
// the top-end phases of track_end_phase.2, seed 2 the phases at 0 with the
// gate at RL + 6.
int test_track_end_inward(const TestArgs& args) {
  const char*             test = "track_end_inward";
  Bench                   b(args);
  const bool              top  = args.seed % 2 == 1;
  const int               gate = b.h.timing().rl + (top ? 4 : 6);
  std::vector<EndSetting> ends;
  if (top) {
    ends = threshold_ends(b);
  } else {
    calm_offsets(b, {});
  }
  for (const EndSetting& end : phase_ends(b, top, gate)) ends.push_back(end);
  restore_with_edges(b, gate, test);
  check_cut_edges(b, ends, "restored", test);

  uint32_t track  = apb(b).rd(PK_REG_TRACK);
  int      margin = static_cast<int>((track >> 4) & 0xFFu);
  int      floor  = static_cast<int>((track >> 12) & 0xFu);
  drift_to_ends(b, ends, -1, kInwardLimit);
  Counts       before = b.counts();
  InwardResult r      = run_inward(b, ends, floor, margin, test);
  judge_inward(b, r, ends, before, floor, test);
  b.h.finish();
  return b.h.errors();
}

// ============================================================================
// track_floor_inward
// ============================================================================
constexpr double  kFloorInside = 6.0;     // codes or steps from the end to a centre at the restore
constexpr int     kFloorStart  = 1;       // codes or steps from the end to the restored setting
constexpr int64_t kFloorStand  = 60000;   // clocks with every eye standing
constexpr int64_t kFloorDrift  = 80000;   // clocks of drift toward mid-range
constexpr int64_t kFlagWait    = 8192;    // eight refresh gaps, each parameter probed in several

// A tracker that holds requirement 2 follows a drift of one step per 10,000
// clocks and one code per 20,000 clocks, so it moves a setting at least that
// fast. A named setting is restored 5 from its centre and must close 2 of
// them, so it is judged from two drift periods of its kind after the
// restore: 20,000 clocks for a phase and 40,000 for a threshold.
int64_t settle_allowance(Bench& b, int kind) {
  const ChannelConfig& config = channel(b).config();
  int64_t              period = kind == kRead || kind == kWrite ? config.timing_drift_clocks
                                                                : config.threshold_drift_clocks;
  double               close  = kFloorInside - kFloorStart - kTrackLimit;
  return static_cast<int64_t>(std::ceil(close - 1e-9)) * period;
}

// Offset that puts a threshold centre on `centre`. The centre moves against
// the offset code for code, and the later passes take up what the eye's
// shape adds.
void place_threshold(Bench& b, int lane, bool upper, double centre) {
  Channel& ch = channel(b);
  for (int pass = 0; pass < 3; ++pass) {
    double now   = upper ? ch.upper_centre(lane) : ch.lower_centre(lane);
    double high  = ch.upper_offset(lane), low = ch.lower_offset(lane);
    if (upper) high += now - centre;
    else low += now - centre;
    ch.set_offsets(lane, high, low);
  }
}

// Lane 7's upper and lane 2's lower threshold, lane 5's read phase and lane
// 11's write phase restored one code or step from their ends with their eye
// centres kFloorInside from the end, the reads gated at RL + 4
std::vector<EndSetting> floor_ends(Bench& b, int gate) {
  Channel& ch = channel(b);
  ch.set_noise(kEndNoise);
  calm_offsets(b, {});
  std::vector<EndSetting> ends = phase_ends(b, true, gate, kFloorInside);
  ends.push_back({kUpper, 7, true});
  ends.push_back({kLower, 2, false});
  place_threshold(b, 7, true, kTopCode[kUpper] - kFloorInside);
  place_threshold(b, 2, false, kFloorInside);
  for (EndSetting& end : ends) end.restored = end.high ? end.end() - kFloorStart : kFloorStart;
  return ends;
}

// Distance of a named setting from its clipped centre over the run
struct FloorFigure {
  double   start        = 0.0;
  double   early        = 0.0;  // largest inside the allowance, not judged
  double   worst        = 0.0;
  int64_t  worst_at     = -1;
  int      worst_live   = 0;
  double   worst_centre = 0.0;
  int64_t  first_over   = -1;
  uint64_t over         = 0;
  double   centre_start = 0.0;
};

struct FloorResult {
  Figures                         figures;
  Figures                         others;  // settings not named, for the report
  std::vector<FloorFigure>        named;
  std::array<LaneLimit, kRxLanes> lanes;
  std::array<int64_t, kRxLanes>   close_since;   // live closer than D_FLOOR to an end since
  std::array<int64_t, kRxLanes>   flag_missing;  // first sample with a flag due and clear
  int64_t                         drift_at = -1;
  int64_t                         planned  = -1;  // last clock of the drift
  int64_t                         end_at   = -1;
  int64_t                         irq_at   = -1;
  int64_t                         alarm_at = -1;
  uint32_t                        alarms   = 0;
};

double clipped_centre(Bench& b, int kind, int lane) {
  return std::max(0.0, std::min(double(kTopCode[kind]), raw_centre(b, kind, lane)));
}

int named_index(const std::vector<EndSetting>& ends, int kind, int lane) {
  for (size_t i = 0; i < ends.size(); ++i) {
    if (ends[i].kind == kind && ends[i].lane == lane) return static_cast<int>(i);
  }
  return -1;
}

// Every setting of every lane against its clipped centre, the named ones
// only after their allowance, and the causes of a limit flag
void sample_floor(Bench& b, FloorResult& r, std::vector<EndSetting>& ends,
                  const std::array<Edges, kRxLanes>& edges, int64_t first, int floor, int margin,
                  const char* test) {
  for (int lane = 0; lane < kRxLanes; ++lane) {
    int live[kKinds], shadow[kKinds];
    read_settings(b, lane, PK_LN_LIVE_RX, PK_LN_LIVE_TX, live);
    read_settings(b, lane, PK_LN_SHADOW_RX, PK_LN_SHADOW_TX, shadow);
    LaneLimit& limit = r.lanes[lane];
    bool       close = false;

    for (int kind = 0; kind < kKinds; ++kind) {
      if (kind == kWrite && lane >= kTxLanes) continue;
      int    top    = kTopCode[kind];
      double centre = clipped_centre(b, kind, lane);
      int    named  = named_index(ends, kind, lane);
      bool   judged = named < 0 || b.now() - first >= settle_allowance(b, kind);
      record(b, r.figures, kind, lane, live[kind], centre, judged, test);
      if (named < 0 && std::fabs(live[kind] - centre) > r.others.worst[kind]) {
        r.others.worst[kind]       = std::fabs(live[kind] - centre);
        r.others.worst_lane[kind]  = lane;
        r.others.worst_clock[kind] = b.now();
      }

      if (named >= 0) {
        FloorFigure& fig   = r.named[named];
        double       error = std::fabs(live[kind] - centre);
        ends[named].live   = live[kind];
        if (!judged) {
          fig.early = std::max(fig.early, error);
        } else {
          if (error > fig.worst || fig.worst_at < 0) {
            fig.worst        = error;
            fig.worst_at     = b.now();
            fig.worst_live   = live[kind];
            fig.worst_centre = centre;
          }
          if (error > kTrackLimit + 1e-9) {
            ++fig.over;
            if (fig.first_over < 0) fig.first_over = b.now();
          }
        }
      }

      for (int value : {live[kind], shadow[kind]}) {
        limit.nearest = std::min(limit.nearest, std::min(value, top - value));
      }
      close |= std::min(live[kind], top - live[kind]) < floor;
      int d = probe_distance(edges[lane], kind, live[kind], margin);
      if (live[kind] - d < 0 && live[kind] + d > top) limit.wide = true;
    }

    if (!close) r.close_since[lane] = -1;
    else if (r.close_since[lane] < 0) r.close_since[lane] = b.now();
  }
  ++r.figures.samples;
}

// Flags of section 9.5. A named lane is probed within D_FLOOR of its end
// from the restore on, and any lane whose live setting stays that close
// for kFlagWait has had a probe there.
void read_flags(Bench& b, FloorResult& r, uint32_t named, int64_t first, int floor) {
  uint32_t flags = apb(b).rd(PK_REG_LANE_LIMIT);
  for (int lane = 0; lane < kRxLanes; ++lane) {
    LaneLimit& limit = r.lanes[lane];
    bool       set   = (flags >> lane) & 1u;
    if (set && limit.flag_seen < 0) {
      limit.flag_seen = b.now();
      limit.caused    = limit.nearest < floor || limit.wide;
    }
    if (!set && limit.flag_seen >= 0 && limit.flag_lost < 0) limit.flag_lost = b.now();

    bool due = (((named >> lane) & 1u) && b.now() - first >= kFlagWait) ||
               (r.close_since[lane] >= 0 && b.now() - r.close_since[lane] >= kFlagWait);
    if (due && !set && r.flag_missing[lane] < 0) r.flag_missing[lane] = b.now();
  }
}

// The eyes stand for kFloorStand clocks and then drift toward mid-range for
// kFloorDrift clocks, with traffic at half the clocks and a sample every
// 1,000 clocks and after every swap
FloorResult run_floor(Bench& b, std::vector<EndSetting>& ends, int floor, int margin,
                      const char* test) {
  FloorResult r;
  r.named.resize(ends.size());
  r.close_since.fill(-1);
  r.flag_missing.fill(-1);

  Controller& ctrl        = b.h.ctrl();
  ctrl.config().occupancy = kOccupancy;
  ctrl.config().traffic   = true;
  channel(b).set_drift(false);
  b.h.set_watchdog(kFloorStand + kFloorDrift + 200000);

  std::array<Edges, kRxLanes> edges;
  for (int lane = 0; lane < kRxLanes; ++lane) edges[lane] = read_edges(b, lane);
  const int64_t  first = b.now();
  const int64_t  drift = first + kFloorStand;
  const int64_t  last  = drift + kFloorDrift;
  const uint32_t named = lane_mask(ends);
  r.planned            = last;

  for (size_t i = 0; i < ends.size(); ++i) {
    r.named[i].centre_start = raw_centre(b, ends[i].kind, ends[i].lane);
    r.named[i].start =
        std::fabs(read_live(b, ends[i].kind, ends[i].lane) - r.named[i].centre_start);
  }
  sample_floor(b, r, ends, edges, first, floor, margin, test);

  while (b.now() < last) {
    if (r.drift_at < 0 && b.now() >= drift) {
      drift_to_ends(b, ends, -1, kFloorDrift);
      r.drift_at = b.now();
    }
    uint64_t swaps = b.h.update_swaps();
    int64_t  next  = b.now() + kSampleEvery;
    if (r.drift_at < 0) next = std::min(next, drift);
    b.h.run_until([&] { return b.h.update_swaps() != swaps || b.now() >= next; },
                  static_cast<uint64_t>(kSampleEvery));

    // A retrain moves the gate and every setting, so the run stops at the
    // alarm that requests it and the samples before it are judged
    uint32_t irq     = apb(b).rd(PK_REG_IRQ_STATUS);
    uint32_t retrain = (apb(b).rd(PK_REG_STATUS) >> 9) & 3u;
    if ((irq & PK_IRQ_ALARM) || retrain != 0) {
      r.alarm_at = b.now();
      r.alarms   = apb(b).rd(PK_REG_ALARMS);
      break;
    }

    sample_floor(b, r, ends, edges, first, floor, margin, test);
    read_flags(b, r, named, first, floor);
    if (r.irq_at < 0 && (irq & PK_IRQ_LIMIT)) r.irq_at = b.now();
  }
  if (r.alarm_at < 0) r.end_at = b.now();
  end_traffic(b);
  return r;
}

void judge_floor(Bench& b, const FloorResult& r, const std::vector<EndSetting>& ends,
                 const Counts& before, int floor, const char* test) {
  const Figures& f = r.figures;

  // Named settings
  for (size_t i = 0; i < ends.size(); ++i) {
    const EndSetting&  end   = ends[i];
    const FloorFigure& fig   = r.named[i];
    int64_t            allow = settle_allowance(b, end.kind);
    b.h.note("%s: lane %d %s restored %d, centre %.2f (%.2f away), now %d against %.2f, "
             "worst %.2f inside the first %lld clocks",
             test, end.lane, kKindName[end.kind], end.restored, fig.centre_start, fig.start,
             end.live, raw_centre(b, end.kind, end.lane), fig.early,
             static_cast<long long>(allow));
    b.h.note("%s: lane %d %s worst %.2f after them at clock %lld (live %d, centre %.2f), "
             "%llu samples over %.0f from %lld, limit flag from %lld",
             test, end.lane, kKindName[end.kind], fig.worst, static_cast<long long>(fig.worst_at),
             fig.worst_live, fig.worst_centre, static_cast<unsigned long long>(fig.over),
             kTrackLimit, static_cast<long long>(fig.first_over),
             static_cast<long long>(r.lanes[end.lane].flag_seen));
  }
  for (int kind = 0; kind < kKinds; ++kind) {
    b.h.note("%s: largest judged %s error %.2f (lane %d, clock %lld), %llu samples over %.0f",
             test, kKindName[kind], f.worst[kind], f.worst_lane[kind],
             static_cast<long long>(f.worst_clock[kind]),
             static_cast<unsigned long long>(f.over[kind]), kTrackLimit);
  }
  const Figures& o = r.others;
  b.h.note("%s: other settings within %.2f, %.2f, %.2f and %.2f (read phase lane %d, write "
           "phase lane %d, upper lane %d, lower lane %d)",
           test, o.worst[kRead], o.worst[kWrite], o.worst[kUpper], o.worst[kLower],
           o.worst_lane[kRead], o.worst_lane[kWrite], o.worst_lane[kUpper], o.worst_lane[kLower]);

  // Run length and stimulus
  b.h.check(r.alarm_at < 0, "%s: monitor alarm or retrain by clock %lld, ALARMS 0x%05x", test,
            static_cast<long long>(r.alarm_at), r.alarms);
  b.h.check(r.alarm_at >= 0 || (r.drift_at >= 0 && r.end_at >= r.planned),
            "%s: drift from %lld, run ended at %lld before clock %lld", test,
            static_cast<long long>(r.drift_at), static_cast<long long>(r.end_at),
            static_cast<long long>(r.planned));
  const ChannelConfig& config = channel(b).config();
  for (size_t i = 0; i < ends.size() && r.alarm_at < 0; ++i) {
    const EndSetting& end    = ends[i];
    double            centre = raw_centre(b, end.kind, end.lane);
    double            inward = end.high ? r.named[i].centre_start - centre
                                        : centre - r.named[i].centre_start;
    int64_t           period = end.kind == kRead || end.kind == kWrite
                                   ? config.timing_drift_clocks
                                   : config.threshold_drift_clocks;
    double            planned = double(kFloorDrift) / double(period);
    b.h.check(std::fabs(inward - planned) <= 1.0,
              "%s: lane %d %s centre moved %.2f toward mid-range, planned %.0f", test, end.lane,
              kKindName[end.kind], inward, planned);
  }

  // Requirement 2 on each named setting after its allowance
  for (size_t i = 0; i < ends.size(); ++i) {
    const EndSetting&  end = ends[i];
    const FloorFigure& fig = r.named[i];
    b.h.check(fig.worst_at >= 0 && fig.worst <= kTrackLimit + 1e-9,
              "%s: lane %d %s %.2f from its clipped centre at clock %lld (live %d, centre "
              "%.2f), %llu samples over %.0f after %lld clocks",
              test, end.lane, kKindName[end.kind], fig.worst,
              static_cast<long long>(fig.worst_at), fig.worst_live, fig.worst_centre,
              static_cast<unsigned long long>(fig.over), kTrackLimit,
              static_cast<long long>(settle_allowance(b, end.kind)));
  }
  judge_traffic(b, f, before, test);

  // Limit flags
  uint32_t limit_reg = apb(b).rd(PK_REG_LANE_LIMIT);
  bool     any_flag  = false;
  for (int lane = 0; lane < kRxLanes; ++lane) {
    const LaneLimit& limit = r.lanes[lane];
    any_flag |= limit.flag_seen >= 0;
    b.h.check(r.flag_missing[lane] < 0,
              "%s: lane %d limit flag clear at %lld with a setting closer than D_FLOOR %d to an "
              "end for %lld clocks",
              test, lane, static_cast<long long>(r.flag_missing[lane]), floor,
              static_cast<long long>(kFlagWait));
    b.h.check(limit.flag_seen < 0 || limit.caused,
              "%s: lane %d limit flag at %lld with its settings %d or more from the ends and D "
              "inside the range, D_FLOOR %d",
              test, lane, static_cast<long long>(limit.flag_seen), limit.nearest, floor);
    b.h.check(limit.flag_lost < 0,
              "%s: lane %d limit flag set at %lld and clear at %lld with no reset", test, lane,
              static_cast<long long>(limit.flag_seen), static_cast<long long>(limit.flag_lost));
    uint32_t stat = apb(b).lane_rd(lane, PK_LN_LANE_STAT);
    b.h.check(bool(stat & PK_LN_STAT_LIMIT) == bool((limit_reg >> lane) & 1u),
              "%s: lane %d LANE_STAT 0x%03x against LANE_LIMIT 0x%05x", test, lane, stat,
              limit_reg);
  }

  // LIMIT in IRQ_STATUS exactly when a flag was raised, and irq from it alone
  uint32_t irq = apb(b).rd(PK_REG_IRQ_STATUS);
  b.h.note("%s: LANE_LIMIT 0x%05x, IRQ_STATUS 0x%03x, LIMIT first seen at %lld", test, limit_reg,
           irq, static_cast<long long>(r.irq_at));
  b.h.check(bool(irq & PK_IRQ_LIMIT) == any_flag,
            "%s: IRQ_STATUS 0x%03x with %s limit flag seen", test, irq, any_flag ? "a" : "no");
  apb(b).wr(PK_REG_IRQ_ENABLE, PK_IRQ_LIMIT);
  b.h.run(2);
  b.h.check(b.h.irq() == any_flag, "%s: irq %d with LIMIT alone enabled and %s limit flag seen",
            test, b.h.irq() ? 1 : 0, any_flag ? "a" : "no");
  apb(b).wr(PK_REG_IRQ_ENABLE, kIrqAll);

  uint32_t proto = apb(b).rd(PK_REG_PROTO);
  uint32_t wrong = PK_IRQ_PROTO | PK_IRQ_UPD_TIMEOUT | PK_IRQ_UPD_DEADLINE | PK_IRQ_ALARM |
                   PK_IRQ_ESCALATION;
  b.h.check(proto == 0 && (irq & wrong) == 0, "%s: PROTO 0x%x, IRQ_STATUS 0x%03x", test, proto,
            irq);
}

// Settings one code or step from their ends, with their eyes centred 5
// further in, stand and then drift toward mid-range. Both seeds take the
// same four settings on channels of their own.
int test_track_floor_inward(const TestArgs& args) {
  const char*             test = "track_floor_inward";
  Bench                   b(args);
  const int               gate = b.h.timing().rl + 4;
  std::vector<EndSetting> ends = floor_ends(b, gate);
  restore_with_edges(b, gate, test, ends);
  check_cut_edges(b, ends, "restored", test);

  for (const EndSetting& end : ends) {
    int    live   = read_live(b, end.kind, end.lane);
    double centre = raw_centre(b, end.kind, end.lane);
    double inside = end.high ? end.end() - centre : centre;
    b.h.check(live == end.restored, "%s: lane %d %s live %d after the restore, written %d", test,
              end.lane, kKindName[end.kind], live, end.restored);
    b.h.check(std::fabs(inside - kFloorInside) <= 0.5,
              "%s: lane %d %s centre %.2f, %.2f from its end, placed at %.1f", test, end.lane,
              kKindName[end.kind], centre, inside, kFloorInside);
  }

  uint32_t track  = apb(b).rd(PK_REG_TRACK);
  int      margin = static_cast<int>((track >> 4) & 0xFFu);
  int      floor  = static_cast<int>((track >> 12) & 0xFu);
  b.h.check(kFloorStart < floor, "%s: D_FLOOR %d does not cover a setting %d from its end", test,
            floor, kFloorStart);

  Counts      before = b.counts();
  FloorResult r      = run_floor(b, ends, floor, margin, test);
  judge_floor(b, r, ends, before, floor, test);
  b.h.finish();
  return b.h.errors();
}

// ============================================================================
// track_floor_restored
// ============================================================================
constexpr double  kCentreInside  = 1.0;     // codes or steps from the end to a named centre
constexpr double  kOnCentre      = 0.01;    // restore to centre, model rounding only
constexpr int64_t kRestoredStand = 20000;   // clocks with every eye standing
constexpr int64_t kRestoredDrift = 140000;  // clocks of drift toward mid-range
constexpr double  kLeastCodes    = 6.0;     // least move of a named threshold centre
constexpr double  kLeastSteps    = 8.0;     // least move of a named phase centre

// Lane 7's upper and lane 2's lower threshold, lane 5's read phase and lane
// 11's write phase restored on eye centres one code or step inside their
// ends, the reads gated at RL + 4
std::vector<EndSetting> centred_floor_ends(Bench& b, int gate) {
  Channel& ch = channel(b);
  ch.set_noise(kEndNoise);
  calm_offsets(b, {});
  std::vector<EndSetting> ends = phase_ends(b, true, gate, kCentreInside);
  ends.push_back({kUpper, 7, true});
  ends.push_back({kLower, 2, false});
  place_threshold(b, 7, true, kTopCode[kUpper] - kCentreInside);
  place_threshold(b, 2, false, kCentreInside);

  const int inside = static_cast<int>(kCentreInside);
  for (EndSetting& end : ends) end.restored = end.high ? end.end() - inside : inside;
  return ends;
}

struct RestoredFigure {
  double   centre_start = 0.0;
  double   worst        = 0.0;
  int64_t  worst_at     = -1;
  int      worst_live   = 0;
  double   worst_centre = 0.0;
  uint64_t over         = 0;
  int64_t  first_over   = -1;
  int      nearest      = 1 << 13;  // live or shadow, codes or steps from the end
  int      farthest     = 0;        // live
  int64_t  left_at      = -1;       // first sample with live D_FLOOR or more from the end
  uint64_t flag_out     = 0;        // samples from then on with the lane's flag set
  uint64_t clear_out    = 0;        // and with it clear
};

struct RestoredResult {
  Figures                         figures;
  Figures                         others;
  std::vector<RestoredFigure>     named;
  std::array<LaneLimit, kRxLanes> lanes;
  std::array<int64_t, kRxLanes>   close_since;
  std::array<int64_t, kRxLanes>   flag_missing;
  std::array<std::array<int64_t, kKinds>, kRxLanes> cause_at;  // first sample with a flag cause
  int64_t  drift_at      = -1;
  int64_t  planned       = -1;
  int64_t  end_at        = -1;
  int64_t  alarm_at      = -1;
  uint32_t alarms        = 0;
  int64_t  irq_at        = -1;  // LIMIT first seen
  int64_t  cleared_at    = -1;  // LIMIT written clear
  uint32_t status_before = 0;
  uint32_t status_after  = 0;
  bool     pin_before    = false;
  bool     pin_after     = false;
  int64_t  again_at      = -1;  // LIMIT seen again after the clear
};

// Every setting of every lane against its clipped centre, and the causes of
// a limit flag
void sample_restored(Bench& b, RestoredResult& r, std::vector<EndSetting>& ends,
                     const std::array<Edges, kRxLanes>& edges, int floor, int margin,
                     const char* test) {
  for (int lane = 0; lane < kRxLanes; ++lane) {
    int live[kKinds], shadow[kKinds];
    read_settings(b, lane, PK_LN_LIVE_RX, PK_LN_LIVE_TX, live);
    read_settings(b, lane, PK_LN_SHADOW_RX, PK_LN_SHADOW_TX, shadow);
    LaneLimit& limit = r.lanes[lane];
    bool       close = false;

    for (int kind = 0; kind < kKinds; ++kind) {
      if (kind == kWrite && lane >= kTxLanes) continue;
      int    top    = kTopCode[kind];
      double centre = clipped_centre(b, kind, lane);
      double error  = std::fabs(live[kind] - centre);
      int    named  = named_index(ends, kind, lane);
      record(b, r.figures, kind, lane, live[kind], centre, true, test);

      if (named < 0 && error > r.others.worst[kind]) {
        r.others.worst[kind]       = error;
        r.others.worst_lane[kind]  = lane;
        r.others.worst_clock[kind] = b.now();
      }
      if (named >= 0) {
        EndSetting&     end = ends[named];
        RestoredFigure& fig = r.named[named];
        end.live            = live[kind];
        if (error > fig.worst || fig.worst_at < 0) {
          fig.worst        = error;
          fig.worst_at     = b.now();
          fig.worst_live   = live[kind];
          fig.worst_centre = centre;
        }
        if (error > kTrackLimit + 1e-9) {
          ++fig.over;
          if (fig.first_over < 0) fig.first_over = b.now();
        }
        int live_gap   = end.high ? top - live[kind] : live[kind];
        int shadow_gap = end.high ? top - shadow[kind] : shadow[kind];
        fig.nearest    = std::min(fig.nearest, std::min(live_gap, shadow_gap));
        fig.farthest   = std::max(fig.farthest, live_gap);
        if (fig.left_at < 0 && live_gap >= floor) fig.left_at = b.now();
      }

      bool cause = false;
      for (int value : {live[kind], shadow[kind]}) {
        int gap       = std::min(value, top - value);
        limit.nearest = std::min(limit.nearest, gap);
        cause |= gap < floor;
      }
      close |= std::min(live[kind], top - live[kind]) < floor;
      int d = probe_distance(edges[lane], kind, live[kind], margin);
      if (live[kind] - d < 0 && live[kind] + d > top) {
        limit.wide = true;
        cause      = true;
      }
      if (cause && r.cause_at[lane][kind] < 0) r.cause_at[lane][kind] = b.now();
    }

    if (!close) r.close_since[lane] = -1;
    else if (r.close_since[lane] < 0) r.close_since[lane] = b.now();
  }
  ++r.figures.samples;
}

// Flags of section 9.5, read after the settings. A named lane is probed
// within D_FLOOR of its end from the restore on, and its flag is kept once
// its setting has stepped out of the floor.
void read_restored_flags(Bench& b, RestoredResult& r, const std::vector<EndSetting>& ends,
                         int64_t first) {
  uint32_t flags = apb(b).rd(PK_REG_LANE_LIMIT);
  uint32_t named = lane_mask(ends);
  for (int lane = 0; lane < kRxLanes; ++lane) {
    LaneLimit& limit = r.lanes[lane];
    bool       set   = (flags >> lane) & 1u;
    if (set && limit.flag_seen < 0) {
      limit.flag_seen = b.now();
      limit.caused    = false;
      for (int kind = 0; kind < kKinds; ++kind) limit.caused |= r.cause_at[lane][kind] >= 0;
    }
    if (!set && limit.flag_seen >= 0 && limit.flag_lost < 0) limit.flag_lost = b.now();

    bool due = (((named >> lane) & 1u) && b.now() - first >= kFlagWait) ||
               (r.close_since[lane] >= 0 && b.now() - r.close_since[lane] >= kFlagWait);
    if (due && !set && r.flag_missing[lane] < 0) r.flag_missing[lane] = b.now();
  }

  for (size_t i = 0; i < ends.size(); ++i) {
    RestoredFigure& fig = r.named[i];
    if (fig.left_at < 0) continue;
    if ((flags >> ends[i].lane) & 1u) ++fig.flag_out;
    else ++fig.clear_out;
  }
}

// LIMIT marks the first limit probe of a setting since reset. Once every
// named lane is flagged it is cleared, with LIMIT alone driving irq, and the
// later probes inside the floor must not raise it again.
void clear_limit(Bench& b, RestoredResult& r) {
  r.status_before = apb(b).rd(PK_REG_IRQ_STATUS);
  apb(b).wr(PK_REG_IRQ_ENABLE, PK_IRQ_LIMIT);
  b.h.run(2);
  r.pin_before = b.h.irq();

  apb(b).wr(PK_REG_IRQ_STATUS, PK_IRQ_LIMIT);
  r.cleared_at = b.now();
  b.h.run(2);
  r.pin_after    = b.h.irq();
  r.status_after = apb(b).rd(PK_REG_IRQ_STATUS);
  apb(b).wr(PK_REG_IRQ_ENABLE, kIrqAll);
}

// The eyes stand for kRestoredStand clocks and then drift toward mid-range
// for kRestoredDrift clocks, with traffic at half the clocks and a sample
// every 1,000 clocks and after every swap
RestoredResult run_restored(Bench& b, std::vector<EndSetting>& ends, int floor, int margin,
                            const char* test) {
  RestoredResult r;
  r.named.resize(ends.size());
  r.close_since.fill(-1);
  r.flag_missing.fill(-1);
  for (std::array<int64_t, kKinds>& lane : r.cause_at) lane.fill(-1);

  Controller& ctrl        = b.h.ctrl();
  ctrl.config().occupancy = kOccupancy;
  ctrl.config().traffic   = true;
  channel(b).set_drift(false);
  b.h.set_watchdog(kRestoredStand + kRestoredDrift + 200000);

  std::array<Edges, kRxLanes> edges;
  for (int lane = 0; lane < kRxLanes; ++lane) edges[lane] = read_edges(b, lane);
  const int64_t  first = b.now();
  const int64_t  drift = first + kRestoredStand;
  const int64_t  last  = drift + kRestoredDrift;
  const uint32_t named = lane_mask(ends);
  r.planned            = last;

  for (size_t i = 0; i < ends.size(); ++i) {
    r.named[i].centre_start = raw_centre(b, ends[i].kind, ends[i].lane);
  }
  sample_restored(b, r, ends, edges, floor, margin, test);
  read_restored_flags(b, r, ends, first);

  while (b.now() < last) {
    if (r.drift_at < 0 && b.now() >= drift) {
      drift_to_ends(b, ends, -1, kRestoredDrift);
      r.drift_at = b.now();
    }
    uint64_t swaps = b.h.update_swaps();
    int64_t  next  = b.now() + kSampleEvery;
    if (r.drift_at < 0) next = std::min(next, drift);
    b.h.run_until([&] { return b.h.update_swaps() != swaps || b.now() >= next; },
                  static_cast<uint64_t>(kSampleEvery));

    // A retrain moves the gate and every setting, so the run stops at the
    // alarm that requests it and the samples before it are judged
    uint32_t irq     = apb(b).rd(PK_REG_IRQ_STATUS);
    uint32_t retrain = (apb(b).rd(PK_REG_STATUS) >> 9) & 3u;
    if ((irq & PK_IRQ_ALARM) || retrain != 0) {
      r.alarm_at = b.now();
      r.alarms   = apb(b).rd(PK_REG_ALARMS);
      break;
    }

    sample_restored(b, r, ends, edges, floor, margin, test);
    read_restored_flags(b, r, ends, first);
    if (irq & PK_IRQ_LIMIT) {
      if (r.irq_at < 0) r.irq_at = b.now();
      if (r.cleared_at >= 0 && r.again_at < 0) r.again_at = b.now();
    }

    bool flagged = true;
    for (int lane = 0; lane < kRxLanes; ++lane) {
      if ((named >> lane) & 1u) flagged &= r.lanes[lane].flag_seen >= 0;
    }
    if (flagged && r.cleared_at < 0) clear_limit(b, r);
  }
  if (r.alarm_at < 0) r.end_at = b.now();
  end_traffic(b);
  return r;
}

void judge_restored(Bench& b, const RestoredResult& r, const std::vector<EndSetting>& ends,
                    const Counts& before, int floor, const char* test) {
  const Figures& f = r.figures;

  // Figures
  for (size_t i = 0; i < ends.size(); ++i) {
    const EndSetting&     end = ends[i];
    const RestoredFigure& fig = r.named[i];
    b.h.note("%s: lane %d %s restored %d on centre %.2f, now %d against %.2f, %d to %d from "
             "its end, D_FLOOR or more from clock %lld, limit flag from %lld",
             test, end.lane, kKindName[end.kind], end.restored, fig.centre_start, end.live,
             raw_centre(b, end.kind, end.lane), fig.nearest, fig.farthest,
             static_cast<long long>(fig.left_at),
             static_cast<long long>(r.lanes[end.lane].flag_seen));
    b.h.note("%s: lane %d %s worst %.2f at clock %lld (live %d, centre %.2f), %llu samples over "
             "%.0f from %lld",
             test, end.lane, kKindName[end.kind], fig.worst, static_cast<long long>(fig.worst_at),
             fig.worst_live, fig.worst_centre, static_cast<unsigned long long>(fig.over),
             kTrackLimit, static_cast<long long>(fig.first_over));
  }
  for (int kind = 0; kind < kKinds; ++kind) {
    b.h.note("%s: largest %s error %.2f (lane %d, clock %lld), %llu samples over %.0f", test,
             kKindName[kind], f.worst[kind], f.worst_lane[kind],
             static_cast<long long>(f.worst_clock[kind]),
             static_cast<unsigned long long>(f.over[kind]), kTrackLimit);
  }
  const Figures& o = r.others;
  b.h.note("%s: other settings within %.2f, %.2f, %.2f and %.2f (read phase lane %d clock %lld, "
           "write phase lane %d clock %lld, upper lane %d clock %lld, lower lane %d clock %lld)",
           test, o.worst[kRead], o.worst[kWrite], o.worst[kUpper], o.worst[kLower],
           o.worst_lane[kRead], static_cast<long long>(o.worst_clock[kRead]),
           o.worst_lane[kWrite], static_cast<long long>(o.worst_clock[kWrite]),
           o.worst_lane[kUpper], static_cast<long long>(o.worst_clock[kUpper]),
           o.worst_lane[kLower], static_cast<long long>(o.worst_clock[kLower]));

  // Run length and stimulus
  b.h.check(r.alarm_at < 0, "%s: monitor alarm or retrain by clock %lld, ALARMS 0x%05x", test,
            static_cast<long long>(r.alarm_at), r.alarms);
  b.h.check(r.alarm_at >= 0 || (r.drift_at >= 0 && r.end_at >= r.planned),
            "%s: drift from %lld, run ended at %lld before clock %lld", test,
            static_cast<long long>(r.drift_at), static_cast<long long>(r.end_at),
            static_cast<long long>(r.planned));
  const ChannelConfig& config = channel(b).config();
  for (size_t i = 0; i < ends.size() && r.alarm_at < 0; ++i) {
    const EndSetting& end    = ends[i];
    bool              phase  = end.kind == kRead || end.kind == kWrite;
    double            centre = raw_centre(b, end.kind, end.lane);
    double            inward = end.high ? r.named[i].centre_start - centre
                                        : centre - r.named[i].centre_start;
    int64_t           period = phase ? config.timing_drift_clocks : config.threshold_drift_clocks;
    double            planned = double(kRestoredDrift) / double(period);
    double            least   = phase ? kLeastSteps : kLeastCodes;
    b.h.check(inward >= least && std::fabs(inward - planned) <= 1.0,
              "%s: lane %d %s centre moved %.2f toward mid-range, planned %.0f, at least %.0f",
              test, end.lane, kKindName[end.kind], inward, planned, least);
  }

  // Requirement 2 from the restore on
  for (size_t i = 0; i < ends.size(); ++i) {
    const EndSetting&     end = ends[i];
    const RestoredFigure& fig = r.named[i];
    b.h.check(fig.worst_at >= 0 && fig.worst <= kTrackLimit + 1e-9,
              "%s: lane %d %s %.2f from its clipped centre at clock %lld (live %d, centre %.2f), "
              "%llu samples over %.0f",
              test, end.lane, kKindName[end.kind], fig.worst,
              static_cast<long long>(fig.worst_at), fig.worst_live, fig.worst_centre,
              static_cast<unsigned long long>(fig.over), kTrackLimit);
  }
  judge_traffic(b, f, before, test);

  // A setting inside the floor steps only away from its end
  for (size_t i = 0; i < ends.size(); ++i) {
    const EndSetting& end = ends[i];
    b.h.check(r.named[i].nearest >= 1, "%s: lane %d %s reached its end %d from code %d", test,
              end.lane, kKindName[end.kind], end.end(), end.restored);
  }

  // Limit flags
  uint32_t limit_reg = apb(b).rd(PK_REG_LANE_LIMIT);
  for (int lane = 0; lane < kRxLanes; ++lane) {
    const LaneLimit& limit = r.lanes[lane];
    b.h.check(r.flag_missing[lane] < 0,
              "%s: lane %d limit flag clear at %lld with a setting closer than D_FLOOR %d to an "
              "end for %lld clocks",
              test, lane, static_cast<long long>(r.flag_missing[lane]), floor,
              static_cast<long long>(kFlagWait));
    b.h.check(limit.flag_seen < 0 || limit.caused,
              "%s: lane %d limit flag at %lld with its settings %d or more from the ends and D "
              "inside the range, D_FLOOR %d",
              test, lane, static_cast<long long>(limit.flag_seen), limit.nearest, floor);
    b.h.check(limit.flag_lost < 0,
              "%s: lane %d limit flag set at %lld and clear at %lld with no reset", test, lane,
              static_cast<long long>(limit.flag_seen), static_cast<long long>(limit.flag_lost));
    uint32_t stat = apb(b).lane_rd(lane, PK_LN_LANE_STAT);
    b.h.check(bool(stat & PK_LN_STAT_LIMIT) == bool((limit_reg >> lane) & 1u),
              "%s: lane %d LANE_STAT 0x%03x against LANE_LIMIT 0x%05x", test, lane, stat,
              limit_reg);
  }
  for (size_t i = 0; i < ends.size(); ++i) {
    const EndSetting&     end = ends[i];
    const RestoredFigure& fig = r.named[i];
    b.h.note("%s: lane %d flag set at %llu and clear at %llu samples after its %s left the floor",
             test, end.lane, static_cast<unsigned long long>(fig.flag_out),
             static_cast<unsigned long long>(fig.clear_out), kKindName[end.kind]);
    b.h.check(fig.left_at >= 0, "%s: lane %d %s never %d or more from its end, so its kept flag "
              "was not seen", test, end.lane, kKindName[end.kind], floor);
    b.h.check(fig.clear_out == 0 && ((limit_reg >> end.lane) & 1u),
              "%s: lane %d limit flag clear at %llu samples after its %s left the floor at %lld, "
              "LANE_LIMIT 0x%05x at the end",
              test, end.lane, static_cast<unsigned long long>(fig.clear_out),
              kKindName[end.kind], static_cast<long long>(fig.left_at), limit_reg);
  }

  // LIMIT interrupt. A later raise is excused only by a flag on another lane
  // or a cause on a setting not named.
  bool excused  = false;
  bool new_flag = false;
  for (int lane = 0; lane < kRxLanes; ++lane) {
    new_flag |= r.cleared_at >= 0 && r.lanes[lane].flag_seen > r.cleared_at;
    for (int kind = 0; kind < kKinds; ++kind) {
      excused |= named_index(ends, kind, lane) < 0 && r.cause_at[lane][kind] >= 0;
    }
  }
  excused |= new_flag;
  uint32_t irq = apb(b).rd(PK_REG_IRQ_STATUS);
  b.h.note("%s: LANE_LIMIT 0x%05x, LIMIT first seen at %lld, cleared at %lld, seen again at %lld, "
           "IRQ_STATUS 0x%03x",
           test, limit_reg, static_cast<long long>(r.irq_at), static_cast<long long>(r.cleared_at),
           static_cast<long long>(r.again_at), irq);
  b.h.check(r.cleared_at >= 0, "%s: the named lanes were never all flagged, LIMIT not cleared",
            test);
  b.h.check(r.cleared_at < 0 || ((r.status_before & PK_IRQ_LIMIT) && r.pin_before),
            "%s: IRQ_STATUS 0x%03x, irq %d with LIMIT alone enabled and every named lane flagged",
            test, r.status_before, r.pin_before ? 1 : 0);
  b.h.check(r.cleared_at < 0 || (!(r.status_after & PK_IRQ_LIMIT) && !r.pin_after),
            "%s: IRQ_STATUS 0x%03x, irq %d after LIMIT was written clear", test, r.status_after,
            r.pin_after ? 1 : 0);
  b.h.check(r.again_at < 0 || excused,
            "%s: LIMIT raised again at %lld by settings already flagged since reset", test,
            static_cast<long long>(r.again_at));
  b.h.check(!new_flag || (irq & PK_IRQ_LIMIT),
            "%s: IRQ_STATUS 0x%03x without LIMIT after a new limit flag", test, irq);
  apb(b).wr(PK_REG_IRQ_ENABLE, PK_IRQ_LIMIT);
  b.h.run(2);
  b.h.check(b.h.irq() == bool(irq & PK_IRQ_LIMIT),
            "%s: irq %d with LIMIT alone enabled, IRQ_STATUS 0x%03x", test, b.h.irq() ? 1 : 0,
            irq);
  apb(b).wr(PK_REG_IRQ_ENABLE, kIrqAll);

  uint32_t proto = apb(b).rd(PK_REG_PROTO);
  uint32_t wrong = PK_IRQ_PROTO | PK_IRQ_UPD_TIMEOUT | PK_IRQ_UPD_DEADLINE | PK_IRQ_ALARM |
                   PK_IRQ_ESCALATION;
  b.h.check(proto == 0 && (irq & wrong) == 0, "%s: PROTO 0x%x, IRQ_STATUS 0x%03x", test, proto,
            irq);
}

// The four settings of track_floor_inward, restored on their eye centres
// one code or step from the end and so inside D_FLOOR, stand and then drift
// toward mid-range. Every setting starts on its centre, so each is judged
// from the restore on with no settling time.
int test_track_floor_restored(const TestArgs& args) {
  const char*             test = "track_floor_restored";
  Bench                   b(args);
  const int               gate = b.h.timing().rl + 4;
  std::vector<EndSetting> ends = centred_floor_ends(b, gate);
  restore_with_edges(b, gate, test, ends);
  check_cut_edges(b, ends, "restored", test);

  for (const EndSetting& end : ends) {
    int    live   = read_live(b, end.kind, end.lane);
    double centre = raw_centre(b, end.kind, end.lane);
    b.h.check(live == end.restored, "%s: lane %d %s live %d after the restore, written %d", test,
              end.lane, kKindName[end.kind], live, end.restored);
    b.h.check(std::fabs(centre - end.restored) <= kOnCentre,
              "%s: lane %d %s centre %.3f, restored %d", test, end.lane, kKindName[end.kind],
              centre, end.restored);
  }

  uint32_t track  = apb(b).rd(PK_REG_TRACK);
  int      margin = static_cast<int>((track >> 4) & 0xFFu);
  int      floor  = static_cast<int>((track >> 12) & 0xFu);
  b.h.check(kCentreInside < floor, "%s: D_FLOOR %d does not cover a setting %.0f from its end",
            test, floor, kCentreInside);

  Counts         before = b.counts();
  RestoredResult r      = run_restored(b, ends, floor, margin, test);
  judge_restored(b, r, ends, before, floor, test);
  b.h.finish();
  return b.h.errors();
}

}  // namespace

const std::vector<TestInfo>& end_tests() {
  static const std::vector<TestInfo> list = {
      {"track_range_end", test_track_range_end, false},
      {"track_end_phase", test_track_end_phase, false},
      {"track_end_trained", test_track_end_trained, false},
      {"track_end_inward", test_track_end_inward, false},
      {"track_floor_inward", test_track_floor_inward, false},
      {"track_floor_restored", test_track_floor_restored, false},
  };
  return list;
}

}  // namespace pk

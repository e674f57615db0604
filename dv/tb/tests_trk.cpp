// ============================================================================
// tests_trk.cpp : drift tracking tests on the whole slice
// ============================================================================
#include <algorithm>
#include <array>
#include <cmath>
#include <cstdio>
#include <functional>
#include <random>
#include <vector>

#include "Vpk_slice.h"
#include "ctrl.h"
#include "harness.h"
#include "pk_regs.h"
#include "tests.h"
#include "track.h"

namespace pk {

const std::vector<TestInfo>& trk_tests();

namespace trk {

// ============================================================================
// Training and latencies
// ============================================================================
void set_latencies(Bench& b, const LatencySet& set) {
  SliceTiming& t = b.h.timing();
  t.cmd_delay    = set.cmd_delay;
  t.rl           = set.rl;
  t.wl           = set.wl;
  t.wcrcl        = set.wcrcl;
}

bool train(Bench& b, const char* test, uint64_t* clocks) {
  uint64_t start = b.h.now();
  if (!b.h.train(test, kTrainLimit + 100000, kTrainLimit + 20000, clocks)) return false;
  b.h.note("%s: training took %llu clocks, gate %d", test,
           static_cast<unsigned long long>(b.h.now() - start), b.h.restored_gate());
  return true;
}

// Reset, latencies, training with every interrupt enabled
bool bring_up(Bench& b, const LatencySet& set, const char* test, uint64_t* clocks) {
  set_latencies(b, set);
  b.h.reset();
  b.h.program_timing();
  apb(b).wr(PK_REG_IRQ_ENABLE, kIrqAll);
  if (!train(b, test, clocks)) return false;
  b.h.check(apb(b).rd(PK_REG_TRACK) & 1u, "%s: TRACK.ENABLE clear after training", test);
  return true;
}

// Target 1: every setting within 2 steps or codes of the analytic centre
void check_trained(Bench& b, const char* test) {
  uint32_t pass = apb(b).rd(PK_REG_LANE_PASS);
  b.h.check(pass == kAllRx, "%s: LANE_PASS 0x%05x after training", test, pass);
  TrainedError error = b.h.check_trained(test, kAllRx);
  b.h.note("%s: training error, read phase %.2f, write phase %.2f, upper %.2f, lower %.2f", test,
           error.worst[kRead], error.worst[kWrite], error.worst[kUpper], error.worst[kLower]);
}

// ============================================================================
// Drift plan
// ============================================================================
// Random directions for a run of `clocks`. A threshold whose centre would
// leave codes 12 to 115 drifts the other way, and about a third of all lane
// parameters reverse somewhere in the middle half of the run.
void plan_drift(Bench& b, int64_t clocks, uint32_t keep_rx, uint32_t keep_tx) {
  Channel&      ch    = channel(b);
  const int64_t start = b.now();
  const double  codes = double(clocks) / double(ch.config().threshold_drift_clocks);
  auto          sign  = [&] { return (b.rng() & 1) ? 1 : -1; };
  auto          when  = [&]() -> int64_t {
    if (b.rng() % 3 != 0) return -1;
    return start + clocks / 4 + static_cast<int64_t>(b.rng() % static_cast<uint64_t>(clocks / 2));
  };
  int reversals = 0;
  for (int lane = 0; lane < kRxLanes; ++lane) {
    if ((keep_rx >> lane) & 1u) continue;
    ch.set_drift_direction(DriftKind::RxTiming, lane, sign());
    for (DriftKind kind : {DriftKind::Upper, DriftKind::Lower}) {
      double centre = kind == DriftKind::Upper ? ch.upper_centre(lane) : ch.lower_centre(lane);
      int    dir    = sign();
      // The offset moves with the direction, so the centre code moves against it
      double end = centre - dir * codes;
      if (end < 12.0 || end > 115.0) dir = -dir;
      ch.set_drift_direction(kind, lane, dir);
    }
    for (DriftKind kind : {DriftKind::RxTiming, DriftKind::Upper, DriftKind::Lower}) {
      int64_t at = when();
      ch.reverse_drift_at(kind, lane, at);
      reversals += at >= 0;
    }
  }
  for (int lane = 0; lane < kTxLanes; ++lane) {
    if ((keep_tx >> lane) & 1u) continue;
    ch.set_drift_direction(DriftKind::TxTiming, lane, sign());
    int64_t at = when();
    ch.reverse_drift_at(DriftKind::TxTiming, lane, at);
    reversals += at >= 0;
  }
  ch.set_drift(true);
  b.h.note("drift: %lld clocks, one PI step per %lld clocks, one code per %lld clocks, %d of 70 "
           "lane parameters reverse",
           static_cast<long long>(clocks), static_cast<long long>(ch.config().timing_drift_clocks),
           static_cast<long long>(ch.config().threshold_drift_clocks), reversals);
}

// ============================================================================
// Tracking error
// ============================================================================

void record(Bench& b, Figures& f, int kind, int lane, int value, double centre, bool judged,
            const char* test) {
  double error = std::fabs(value - centre);
  if (!judged) return;
  if (error > f.worst[kind]) {
    f.worst[kind]       = error;
    f.worst_lane[kind]  = lane;
    f.worst_clock[kind] = b.now();
  }
  // A centre the test placed on a whole code carries rounding from the
  // channel model's offset sums, so exactly 3 may compute a hair above it
  if (error <= kTrackLimit + 1e-9) return;
  ++f.over[kind];
  if (f.reported++ < kReportLimit) {
    b.h.fail("%s: lane %d live %s %d, channel centre %.2f, %.2f away, limit %.0f", test, lane,
             kKindName[kind], value, centre, error, kTrackLimit);
  }
}

// Live settings read from the registers against the centres of this moment
void sample(Bench& b, Figures& f, const Judge& judge, const char* test) {
  Channel& ch   = channel(b);
  int      rl   = b.h.timing().rl;
  int      gate = b.h.restored_gate();
  for (int lane = 0; lane < kRxLanes; ++lane) {
    uint32_t live  = apb(b).lane_rd(lane, PK_LN_LIVE_RX);
    bool     rx    = (judge.rx_lanes >> lane) & 1u;
    double   upper = ch.upper_centre(lane), lower = ch.lower_centre(lane);
    bool     upper_judged =
        rx && (!((judge.in_range_upper >> lane) & 1u) || (upper >= 0.0 && upper <= 127.0));
    bool lower_judged =
        rx && (!((judge.in_range_lower >> lane) & 1u) || (lower >= 0.0 && lower <= 127.0));
    record(b, f, kRead, lane, PK_LN_RX_PHASE(live), ch.read_phase_centre(lane, rl, gate), rx, test);
    record(b, f, kUpper, lane, PK_LN_RX_UPPER(live), upper, upper_judged, test);
    record(b, f, kLower, lane, PK_LN_RX_LOWER(live), lower, lower_judged, test);
    if (lane < kTxLanes) {
      uint32_t write = PK_LN_TX_PHASE(apb(b).lane_rd(lane, PK_LN_LIVE_TX));
      record(b, f, kWrite, lane, static_cast<int>(write), ch.write_phase_centre(lane),
             (judge.tx_lanes >> lane) & 1u, test);
    }
  }
  ++f.samples;
}

// Random traffic at 70% for `clocks`, a sample every 1,000 clocks, and an
// optional hook after each sample
void track(Bench& b, int64_t clocks, const Judge& judge, Figures& f, const char* test,
           const std::function<void()>& after_sample) {
  Controller& ctrl = b.h.ctrl();
  ctrl.config().traffic = true;
  b.h.set_watchdog(static_cast<uint64_t>(clocks) + 200000);
  const int64_t start = b.now();
  const int64_t end   = start + clocks;
  for (int64_t next = start + kSampleEvery; next <= end; next += kSampleEvery) {
    if (b.now() < next) b.h.run(static_cast<uint64_t>(next - b.now()));
    sample(b, f, judge, test);
    if (after_sample) after_sample();
  }
  if (b.now() < end) b.h.run(static_cast<uint64_t>(end - b.now()));
  end_traffic(b);
}

void end_traffic(Bench& b) {
  Controller& ctrl      = b.h.ctrl();
  ctrl.config().traffic = false;
  ctrl.drain();

  // The DRAM samples the last write a few clocks after its data has left
  b.h.run(static_cast<uint64_t>(b.h.timing().cmd_delay + b.h.timing().wl + 8));
}

// Figures of one run and its common checks
void report(Bench& b, const Figures& f, const Counts& before, const char* test) {
  Controller& ctrl = b.h.ctrl();
  Counts      now  = b.counts();
  uint64_t    reads     = now.reads - before.reads;
  uint64_t    returned  = (now.checked - before.checked) + (now.unchecked - before.unchecked);
  uint64_t    writes    = now.writes - before.writes;
  uint64_t    stored    = now.dram_writes - before.dram_writes;
  uint64_t    swaps     = now.swaps - before.swaps;
  uint64_t    requests  = now.requests - before.requests;
  uint64_t    withdrawn = now.withdrawn - before.withdrawn;
  double      occupancy =
      double(now.busy - before.busy) / double(std::max<uint64_t>(1, now.owned - before.owned));

  for (int kind = 0; kind < kKinds; ++kind) {
    b.h.note("%s: largest %s error %.2f (lane %d, clock %lld), %llu samples over %.0f", test,
             kKindName[kind], f.worst[kind], f.worst_lane[kind],
             static_cast<long long>(f.worst_clock[kind]),
             static_cast<unsigned long long>(f.over[kind]), kTrackLimit);
  }
  b.h.note("%s: %llu samples, %llu update requests, %llu swaps, %llu withdrawn, %llu drift steps",
           test, static_cast<unsigned long long>(f.samples),
           static_cast<unsigned long long>(requests), static_cast<unsigned long long>(swaps),
           static_cast<unsigned long long>(withdrawn),
           static_cast<unsigned long long>(channel(b).drift_steps()));
  b.h.note("%s: %llu RD (%llu checked, %llu closed eye, %llu lost), %llu WR (%llu lost), "
           "occupancy %.2f, %llu bursts watched in flight",
           test, static_cast<unsigned long long>(reads),
           static_cast<unsigned long long>(now.checked - before.checked),
           static_cast<unsigned long long>(now.unchecked - before.unchecked),
           static_cast<unsigned long long>(reads - returned),
           static_cast<unsigned long long>(writes),
           static_cast<unsigned long long>(writes - stored), occupancy,
           static_cast<unsigned long long>(b.h.invariant_bursts()));

  b.h.check(f.over_total() == 0, "%s: %llu settings over %.0f from the centre in %llu samples",
            test, static_cast<unsigned long long>(f.over_total()), kTrackLimit,
            static_cast<unsigned long long>(f.samples));
  b.h.check(reads == returned, "%s: %llu of %llu reads returned no data", test,
            static_cast<unsigned long long>(reads - returned),
            static_cast<unsigned long long>(reads));
  b.h.check(writes == stored, "%s: %llu of %llu writes never reached the DRAM", test,
            static_cast<unsigned long long>(writes - stored),
            static_cast<unsigned long long>(writes));
  b.h.check(now.checked - before.checked > reads / 2, "%s: only %llu of %llu reads checked", test,
            static_cast<unsigned long long>(now.checked - before.checked),
            static_cast<unsigned long long>(reads));
  b.h.check(occupancy > 0.6 && occupancy < 0.8, "%s: occupancy %.2f, programmed 0.70", test,
            occupancy);
  b.h.check(swaps > 0, "%s: no tracking swap", test);
  b.h.check(ctrl.mismatches() == 0, "%s: %llu reads differ from the written data", test,
            static_cast<unsigned long long>(ctrl.mismatches()));
}

// A controller that keeps every rule and grants at once sees no rule break,
// timeout, deadline, alarm or escalation
void check_quiet_irq(Bench& b, const char* test) {
  uint32_t proto = apb(b).rd(PK_REG_PROTO);
  uint32_t irq   = apb(b).rd(PK_REG_IRQ_STATUS);
  b.h.note("%s: IRQ_STATUS 0x%03x, PROTO 0x%x, LANE_CLAMP 0x%05x, LANE_LIMIT 0x%05x", test, irq,
           proto, apb(b).rd(PK_REG_LANE_CLAMP), apb(b).rd(PK_REG_LANE_LIMIT));
  b.h.check(proto == 0, "%s: PROTO 0x%x", test, proto);
  uint32_t wrong = PK_IRQ_PROTO | PK_IRQ_UPD_TIMEOUT | PK_IRQ_UPD_DEADLINE | PK_IRQ_ALARM |
                   PK_IRQ_ESCALATION;
  b.h.check((irq & wrong) == 0, "%s: IRQ_STATUS 0x%03x", test, irq);
}

// Drift, track and judge every setting
void drift_and_judge(Bench& b, int64_t clocks, const char* test) {
  plan_drift(b, clocks);
  Figures f;
  Counts  before = b.counts();
  track(b, clocks, Judge(), f, test);
  report(b, f, before, test);
  check_quiet_irq(b, test);
}
}  // namespace trk

namespace {

using namespace trk;

int run_track_drift(const TestArgs& args, const LatencySet& set, int64_t clocks,
                    const char* test) {
  Bench b(args);
  if (!bring_up(b, set, test)) return b.h.errors();
  b.h.note("%s: CMD_DELAY %d, RL %d, WL %d, WCRCL %d, tREFI %d, tRFC %d", test, set.cmd_delay,
           set.rl, set.wl, set.wcrcl, b.h.timing().trefi, b.h.timing().trfc);
  drift_and_judge(b, clocks, test);
  b.h.finish();
  return b.h.errors();
}

const LatencySet kLargest  = {8, 16, 8, 8};
const LatencySet kSmallest = {1, 4, 4, 1};  // WL 4 is the least for tWRLAT 0 at CMD_DELAY 1
const LatencySet kLeastWl  = {4, 4, 1, 1};

// ============================================================================
// track_drift, track_drift_max
// ============================================================================
int test_track_drift(const TestArgs& args) {
  return run_track_drift(args, kDefault, soak_length(args, 500000), "track_drift");
}

int test_track_drift_max(const TestArgs& args) {
  return run_track_drift(args, kLargest, soak_length(args, 200000), "track_drift_max");
}

// ============================================================================
// train_latency
// ============================================================================
// Training (target 1) and tracking (target 2) at both ends of the latencies
int test_train_latency(const TestArgs& args) {
  int errors = 0;
  const LatencySet sets[] = {kSmallest, kLeastWl, kLargest};
  for (size_t i = 0; i < 3; ++i) {
    TestArgs run = args;
    run.seed     = args.seed * 8 + i;
    Bench    b(run);
    uint64_t clocks = 0;
    const LatencySet& set = sets[i];
    b.h.note("train_latency: CMD_DELAY %d, RL %d, WL %d, WCRCL %d, channel seed %llu",
             set.cmd_delay, set.rl, set.wl, set.wcrcl, static_cast<unsigned long long>(run.seed));
    if (bring_up(b, set, "train_latency", &clocks)) {
      b.h.check(clocks <= kTrainLimit, "train_latency: training took %llu clocks",
                static_cast<unsigned long long>(clocks));
      check_trained(b, "train_latency");
      drift_and_judge(b, soak_length(args, 120000), "train_latency");
    }
    b.h.finish();
    errors += b.h.errors();
  }
  return errors;
}

// ============================================================================
// track_restore
// ============================================================================
// Everything software can read after training goes back in by the restore
// sequence, and the restored slice must track as the trained one did.
int test_track_restore(const TestArgs& args) {
  const char* test = "track_restore";
  Bench       b(args);
  if (!bring_up(b, kDefault, test)) return b.h.errors();

  std::array<LaneRestore, kRxLanes> lanes{};
  std::array<uint32_t, kRxLanes>    edge_rx{}, edge_thr{}, edge_tx{};
  for (int lane = 0; lane < kRxLanes; ++lane) {
    uint32_t live           = apb(b).lane_rd(lane, PK_LN_LIVE_RX);
    lanes[lane].read_phase  = static_cast<int>(PK_LN_RX_PHASE(live));
    lanes[lane].upper       = static_cast<int>(PK_LN_RX_UPPER(live));
    lanes[lane].lower       = static_cast<int>(PK_LN_RX_LOWER(live));
    lanes[lane].write_phase = 0;
    edge_rx[lane]           = apb(b).lane_rd(lane, PK_LN_EDGE_RX);
    edge_thr[lane]          = apb(b).lane_rd(lane, PK_LN_EDGE_THR);
    if (lane < kTxLanes) {
      lanes[lane].write_phase =
          static_cast<int>(PK_LN_TX_PHASE(apb(b).lane_rd(lane, PK_LN_LIVE_TX)));
      edge_tx[lane] = apb(b).lane_rd(lane, PK_LN_EDGE_TX);
    }
  }
  int gate = static_cast<int>(PK_LATENCY_GATE(apb(b).rd(PK_REG_LATENCY)));
  b.h.note("%s: read out %d lanes, gate %d", test, kRxLanes, gate);

  // Data written before the reset reads back after the restore
  Controller& ctrl = b.h.ctrl();
  for (uint32_t i = 0; i < 16; ++i) ctrl.write(0x200000u + 64u * i, ctrl.random_burst());
  ctrl.drain();
  b.h.run(64);

  b.h.reset();
  b.h.program_timing();
  apb(b).wr(PK_REG_IRQ_ENABLE, kIrqAll);
  for (int lane = 0; lane < kRxLanes; ++lane) {
    apb(b).lane_wr(lane, PK_LN_EDGE_RX, edge_rx[lane]);
    apb(b).lane_wr(lane, PK_LN_EDGE_THR, edge_thr[lane]);
    if (lane < kTxLanes) apb(b).lane_wr(lane, PK_LN_EDGE_TX, edge_tx[lane]);
  }
  b.h.restore(lanes, gate);

  // Edges and settings as they were read out
  int edges_lost = 0, settings_lost = 0;
  for (int lane = 0; lane < kRxLanes; ++lane) {
    uint32_t rx  = apb(b).lane_rd(lane, PK_LN_EDGE_RX);
    uint32_t thr = apb(b).lane_rd(lane, PK_LN_EDGE_THR);
    uint32_t tx  = lane < kTxLanes ? apb(b).lane_rd(lane, PK_LN_EDGE_TX) : 0;
    if (rx != edge_rx[lane] || thr != edge_thr[lane] || tx != edge_tx[lane]) {
      if (edges_lost++ < 3) {
        b.h.fail("%s: lane %d edges after the restore RX 0x%08x THR 0x%08x TX 0x%08x, read out "
                 "0x%08x 0x%08x 0x%08x",
                 test, lane, rx, thr, tx, edge_rx[lane], edge_thr[lane], edge_tx[lane]);
      }
    }
    uint32_t live = apb(b).lane_rd(lane, PK_LN_LIVE_RX);
    if (live != PK_LN_RX(lanes[lane].read_phase, lanes[lane].upper, lanes[lane].lower) &&
        settings_lost++ < 3) {
      b.h.fail("%s: lane %d LIVE_RX 0x%08x after the restore", test, lane, live);
    }
  }
  b.h.note("%s: %d lanes lost their edges and %d their settings in the restore", test, edges_lost,
           settings_lost);
  for (uint32_t i = 0; i < 16; ++i) ctrl.read(0x200000u + 64u * i);
  ctrl.drain();

  drift_and_judge(b, 150000, test);
  b.h.finish();
  return b.h.errors();
}

// ============================================================================
// track_range
// ============================================================================
// One lane's upper eye and another lane's lower eye drift past the ends of
// the DAC range. Codes wrapped past an end would show on the AFE ports as a
// jump across the range, which the port checker and this test both look for.
int test_track_range(const TestArgs& args) {
  const char* test = "track_range";
  Bench       b(args);
  Channel&    ch   = channel(b);
  const int   up   = static_cast<int>(args.seed % kDqLanes);
  const int   down = (up + 7) % kDqLanes;

  // Centres put at codes 108 and 20, the largest slicer offsets that
  // training must handle
  ch.set_offsets(up, ch.upper_offset(up) + (ch.upper_centre(up) - 108.0), ch.lower_offset(up));
  ch.set_offsets(down, ch.upper_offset(down),
                 ch.lower_offset(down) + (ch.lower_centre(down) - 20.0));
  b.h.note("%s: lane %d upper centre %.1f, lane %d lower centre %.1f", test, up,
           ch.upper_centre(up), down, ch.lower_centre(down));
  if (!bring_up(b, kDefault, test)) return b.h.errors();

  const int64_t clocks = 460000;
  plan_drift(b, clocks, (1u << up) | (1u << down));
  ch.set_drift_direction(DriftKind::RxTiming, up, 1);
  ch.set_drift_direction(DriftKind::RxTiming, down, -1);
  ch.set_drift_direction(DriftKind::Upper, up, -1);   // centre rises
  ch.set_drift_direction(DriftKind::Lower, down, 1);  // centre falls
  ch.set_drift_direction(DriftKind::Lower, up, ch.lower_centre(up) < 64.0 ? -1 : 1);
  ch.set_drift_direction(DriftKind::Upper, down, ch.upper_centre(down) < 64.0 ? -1 : 1);
  for (DriftKind kind : {DriftKind::RxTiming, DriftKind::Upper, DriftKind::Lower}) {
    ch.reverse_drift_at(kind, up, -1);
    ch.reverse_drift_at(kind, down, -1);
  }

  // Extreme codes on the ports of the two lanes once their eyes near the
  // ends, outside retrains, whose sweeps cover the whole range
  int lowest_upper = 127, highest_lower = 0, highest_upper = 0, lowest_lower = 127;
  b.h.add_monitor([&] {
    if (!b.h.init_complete() || (b.h.phyupd_req() && b.h.phyupd_type() != 0)) return;
    int upper = b.h.codes().upper[up], lower = b.h.codes().lower[down];
    highest_upper = std::max(highest_upper, upper);
    lowest_lower  = std::min(lowest_lower, lower);
    if (ch.upper_centre(up) > 118.0) lowest_upper = std::min(lowest_upper, upper);
    if (ch.lower_centre(down) < 9.0) highest_lower = std::max(highest_lower, lower);
  });

  int64_t  limit_up = -1, limit_down = -1, irq_at = -1, stray_limit = -1;
  uint32_t stray_lanes = 0;
  Judge   judge;
  judge.in_range_upper = 1u << up;
  judge.in_range_lower = 1u << down;
  Figures f;
  Counts  before = b.counts();
  track(b, clocks, judge, f, test, [&] {
    uint32_t flags = apb(b).rd(PK_REG_LANE_LIMIT);
    if (limit_up < 0 && ((flags >> up) & 1u)) limit_up = b.now();
    if (limit_down < 0 && ((flags >> down) & 1u)) limit_down = b.now();
    if (irq_at < 0 && (apb(b).rd(PK_REG_IRQ_STATUS) & PK_IRQ_LIMIT) && b.h.irq()) irq_at = b.now();
    uint32_t others = flags & ~((1u << up) | (1u << down));
    if (others && stray_limit < 0) {
      stray_limit = b.now();
      stray_lanes = others;
    }
  });
  b.h.check(stray_limit < 0, "%s: LANE_LIMIT named lanes 0x%05x, far from the range ends, at %lld",
            test, stray_lanes, static_cast<long long>(stray_limit));
  uint32_t live_up   = apb(b).lane_rd(up, PK_LN_LIVE_RX);
  uint32_t live_down = apb(b).lane_rd(down, PK_LN_LIVE_RX);
  b.h.note("%s: lane %d upper centre %.1f live %u, port codes %d..%d; lane %d lower centre %.1f "
           "live %u, port codes %d..%d",
           test, up, ch.upper_centre(up), PK_LN_RX_UPPER(live_up), lowest_upper, highest_upper,
           down, ch.lower_centre(down), PK_LN_RX_LOWER(live_down), lowest_lower, highest_lower);
  b.h.note("%s: limit flag of lane %d from clock %lld, of lane %d from %lld, LIMIT interrupt "
           "seen at %lld",
           test, up, static_cast<long long>(limit_up), down, static_cast<long long>(limit_down),
           static_cast<long long>(irq_at));
  b.h.check(ch.upper_centre(up) > 127.0 && ch.lower_centre(down) < 0.0,
            "%s: the eyes did not drift past the range ends", test);
  b.h.check(limit_up >= 0, "%s: lane %d limit flag never set with its upper centre at %.1f", test,
            up, ch.upper_centre(up));
  b.h.check(limit_down >= 0, "%s: lane %d limit flag never set with its lower centre at %.1f",
            test, down, ch.lower_centre(down));
  b.h.check(irq_at >= 0, "%s: LIMIT interrupt and irq not seen", test);
  b.h.check(lowest_upper >= 64 && highest_lower <= 63,
            "%s: a threshold code crossed the range (lane %d upper down to %d, lane %d lower up "
            "to %d)",
            test, up, lowest_upper, down, highest_lower);
  report(b, f, before, test);
  uint32_t proto = apb(b).rd(PK_REG_PROTO);
  b.h.check(proto == 0, "%s: PROTO 0x%x", test, proto);
  b.h.finish();
  return b.h.errors();
}

// ============================================================================
// track_wrap
// ============================================================================
// Write eyes start 4 steps from a TX PI wrap and drift across it, half of
// them downward and half upward, so the symbol delay must carry both ways.
int test_track_wrap(const TestArgs& args) {
  const char* test = "track_wrap";
  Bench       b(args);
  Channel&    ch = channel(b);
  std::vector<int> lanes, start(kTxLanes, 0), boundary(kTxLanes, 0);
  for (int lane = 0; lane < kTxLanes; lane += 2) {
    int    down   = (lane / 2) % 2 == 0;
    int    wrap   = 64 * (6 + static_cast<int>(b.rng() % 4));
    double centre = wrap + (down ? 4.0 : -4.0);
    ch.set_tx_skew(lane, 8.0 - centre / 64.0);
    boundary[lane] = wrap;
    lanes.push_back(lane);
  }
  if (!bring_up(b, kDefault, test)) return b.h.errors();

  const int64_t clocks = 110000;
  uint32_t      keep   = 0;
  for (int lane : lanes) keep |= 1u << lane;
  plan_drift(b, clocks, 0, keep);
  for (int lane : lanes) {
    bool down = (lane / 2) % 2 == 0;
    // Skew grows with the direction, so the write centre moves against it
    ch.set_drift_direction(DriftKind::TxTiming, lane, down ? 1 : -1);
    ch.reverse_drift_at(DriftKind::TxTiming, lane, -1);
    start[lane] = static_cast<int>(PK_LN_TX_PHASE(apb(b).lane_rd(lane, PK_LN_LIVE_TX)));
  }
  Figures f;
  Counts  before = b.counts();
  track(b, clocks, Judge(), f, test);
  for (int lane : lanes) {
    int    end    = static_cast<int>(PK_LN_TX_PHASE(apb(b).lane_rd(lane, PK_LN_LIVE_TX)));
    double centre = ch.write_phase_centre(lane);
    b.h.note("%s: lane %d write phase %d (delay %d, PI %d) to %d (delay %d, PI %d), centre %.1f, "
             "wrap at %d",
             test, lane, start[lane], start[lane] >> 6, start[lane] & 63, end, end >> 6, end & 63,
             centre, boundary[lane]);
    bool crossed = (start[lane] >= boundary[lane]) != (end >= boundary[lane]);
    b.h.check(crossed && (end >> 6) != (start[lane] >> 6),
              "%s: lane %d write phase %d to %d did not carry across %d", test, lane, start[lane],
              end, boundary[lane]);
  }
  report(b, f, before, test);
  check_quiet_irq(b, test);
  b.h.finish();
  return b.h.errors();
}

// ============================================================================
// track_gap_step
// ============================================================================
// A shadow override written at chosen clocks of a refresh gap makes a step due
// while the tracker owns the bus. No tracking request may rise inside any gap,
// and each override's request must follow its gap before the next REF.
int test_track_gap_step(const TestArgs& args) {
  const char* test = "track_gap_step";
  Bench       b(args);
  if (!bring_up(b, kDefault, test)) return b.h.errors();
  apb(b).wr(PK_REG_PHYUPD_TIME, PK_PHYUPD_TIME(1024, 16));

  std::vector<int64_t> rises;
  bool                 req_q = false;
  b.h.add_monitor([&] {
    bool req = b.h.phyupd_req();
    if (req && !req_q && b.h.phyupd_type() == 0) rises.push_back(b.now());
    req_q = req;
  });

  const int64_t clocks = 60000;
  plan_drift(b, clocks);
  Controller&  ctrl = b.h.ctrl();
  ctrl.config().traffic = true;
  b.h.set_watchdog(static_cast<uint64_t>(clocks) + 100000);
  const int      trfc    = b.h.timing().trfc;
  const int      offsets[] = {0, 1, 2, 8, 40, 80, 120, trfc - 12, trfc - 4, trfc - 3, trfc - 2};
  struct Override {
    int64_t ref;
    int64_t written;
    int     lane;
  };
  std::vector<Override> overrides;
  int64_t start = b.now();
  size_t  iteration = 0;
  while (b.now() - start < clocks) {
    // Two steps from live, so a swap or a tracker step before the write
    // cannot make the override equal to live
    int      lane  = static_cast<int>(b.rng() % kRxLanes);
    uint32_t live  = apb(b).lane_rd(lane, PK_LN_LIVE_RX);
    int      step  = (b.rng() & 1) ? 2 : -2;
    int      phase = static_cast<int>(PK_LN_RX_PHASE(live)) + step;
    size_t   seen  = b.refs.size();
    if (!b.h.run_until([&] { return b.refs.size() > seen; }, 4000)) {
      b.h.fail("%s: no controller REF within 4000 clocks", test);
      break;
    }
    int64_t ref    = b.refs.back();
    int     offset = offsets[iteration++ % (sizeof offsets / sizeof offsets[0])];
    b.h.run_until([&] { return b.now() >= ref + offset; }, static_cast<uint64_t>(trfc));
    apb(b).lane_wr(lane, PK_LN_SHADOW_RX,
                   PK_LN_RX(phase, PK_LN_RX_UPPER(live), PK_LN_RX_LOWER(live)));
    overrides.push_back({ref, b.now(), lane});
    b.h.run(b.h.timing().trefi / 2);
  }
  ctrl.config().traffic = false;
  ctrl.drain();
  b.h.run(2 * b.h.timing().trefi);

  // No rise inside a gap, counted from the clock after the REF was taken
  int inside = 0;
  for (int64_t rise : rises) {
    for (int64_t ref : b.refs) {
      if (rise > ref && rise < ref + trfc) {
        if (++inside <= kReportLimit) {
          b.h.fail("%s: tracking request rose at %lld, %lld clocks into the gap of the REF at %lld",
                   test, static_cast<long long>(rise), static_cast<long long>(rise - ref),
                   static_cast<long long>(ref));
        }
      }
    }
  }

  // Each override: a request after its gap and before the next REF
  int followed = 0, largest = 0, missed = 0;
  for (const Override& o : overrides) {
    int64_t end  = o.ref + trfc;
    auto    next = std::upper_bound(b.refs.begin(), b.refs.end(), o.ref);
    int64_t stop = next == b.refs.end() ? end + b.h.timing().trefi : *next;
    auto    rise = std::lower_bound(rises.begin(), rises.end(), o.written);
    bool    ok   = rise != rises.end() && *rise >= end && *rise < stop;
    if (ok) {
      ++followed;
      largest = std::max(largest, static_cast<int>(*rise - end));
    }
    if (!ok && ++missed <= kReportLimit) {
      b.h.fail("%s: override of lane %d written at %lld in the gap of the REF at %lld: next "
               "request at %lld, gap ends %lld, next REF %lld",
               test, o.lane, static_cast<long long>(o.written), static_cast<long long>(o.ref),
               rise == rises.end() ? -1LL : static_cast<long long>(*rise),
               static_cast<long long>(end), static_cast<long long>(stop));
    }
  }
  b.h.check(missed == 0, "%s: %d of %zu overrides not requested between their gap's end and the "
                         "next REF",
            test, missed, overrides.size());
  b.h.note("%s: %zu overrides written in gaps, %d followed by a request after the gap (at most %d "
           "clocks after its end), %zu tracking requests, %d inside a gap, %zu REF",
           test, overrides.size(), followed, largest, rises.size(), inside, b.refs.size());
  b.h.check(inside == 0, "%s: %d tracking requests rose inside a refresh gap", test, inside);
  b.h.check(overrides.size() >= 20, "%s: only %zu overrides", test, overrides.size());
  b.h.check(b.h.update_timeouts() == 0, "%s: %llu requests withdrawn", test,
            static_cast<unsigned long long>(b.h.update_timeouts()));
  check_quiet_irq(b, test);
  b.h.finish();
  return b.h.errors();
}

// ============================================================================
// track_rl16
// ============================================================================
// At RL 16 and tRFC 160 the controller's first burst after each REF is issued
// at exactly tRFC. The AFE codes its samples or words meet must be the live
// settings, so every probe of the gap has been put back by then.
struct CodeLog {
  static constexpr int kDepth = 512;
  std::array<AfeCodes, kDepth> codes{};
  int64_t                      last = -1;

  void push(int64_t clock, const AfeCodes& value) {
    codes[static_cast<size_t>(clock % kDepth)] = value;
    last                                       = clock;
  }
  const AfeCodes* at(int64_t clock) const {
    if (clock > last || clock <= last - kDepth || clock < 0) return nullptr;
    return &codes[static_cast<size_t>(clock % kDepth)];
  }
};

int run_first_bursts(Bench& b, CodeLog& log, int op, int gaps, uint32_t& fresh, const char* test) {
  const SliceTiming& t     = b.h.timing();
  Controller&        ctrl  = b.h.ctrl();
  Channel&           ch    = channel(b);
  const char*        name  = op == kOpRd ? "RD" : "WR";
  int                checked = 0, late = 0, swapped = 0, probed = 0, wrong = 0;
  const uint32_t     kOld  = 0x300000u;

  ctrl.config().traffic = true;
  for (int gap = 0; gap < gaps; ++gap) {
    size_t seen = b.refs.size();
    if (!b.h.run_until([&] { return b.refs.size() > seen; }, 4000)) {
      b.h.fail("%s: no controller REF within 4000 clocks", test);
      break;
    }
    int64_t  ref    = b.refs.back();
    size_t   index  = b.refs.size() - 1;
    uint64_t swaps0 = b.h.update_swaps();
    b.h.run_until([&] { return b.now() >= ref + t.trfc - 1; }, static_cast<uint64_t>(t.trfc));
    if (op == kOpRd) ctrl.read(kOld + 64u * static_cast<uint32_t>(gap % 16));
    else ctrl.write(fresh += 64u, ctrl.random_burst());
    b.h.run_until([&] { return b.first_after_ref[index] >= 0; }, 400);
    int64_t issue = b.first_after_ref[index];
    if (issue != ref + t.trfc || b.first_op[index] != op) {
      ++late;
      continue;
    }

    // Clocks whose codes the burst meets, on the DRAM port's timeline
    int64_t dram = issue + t.dfi_to_dram();
    int64_t last_clock = 0;
    std::vector<std::pair<int64_t, int>> rx_clocks, tx_clocks;  // clock, lane
    auto add_rx = [&](int lane, int64_t interval) {
      int pi = b.h.codes().rx_pi[lane];
      int64_t first = ch.rx_sample_of(lane, 40 * interval, pi) / 40;
      int64_t final = ch.rx_sample_of(lane, 40 * interval + 39, pi) / 40;
      for (int64_t c = first; c <= final; ++c) rx_clocks.push_back({c, lane});
      last_clock = std::max(last_clock, final);
    };
    if (op == kOpRd) {
      for (int lane = 0; lane < kRxLanes; ++lane) add_rx(lane, dram + t.rl);
    } else {
      for (int lane = 0; lane < kTxLanes; ++lane) {
        tx_clocks.push_back({dram + t.wl - 1, lane});
        tx_clocks.push_back({dram + t.wl, lane});
      }
      for (int lane = kDqLanes; lane < kRxLanes; ++lane) add_rx(lane, dram + t.wl + t.wcrcl);
      last_clock = std::max(last_clock, dram + t.wl);
    }
    b.h.run_until([&] { return b.now() > last_clock + 1; }, 200);

    // The settings before the REF, or the live ones read now when a swap or
    // a rollback came in between. A probe code is neither.
    std::array<uint32_t, kRxLanes> live_rx{};
    std::array<uint32_t, kTxLanes> live_tx{};
    for (int lane = 0; lane < kRxLanes; ++lane) live_rx[lane] = apb(b).lane_rd(lane, PK_LN_LIVE_RX);
    for (int lane = 0; lane < kTxLanes; ++lane) live_tx[lane] = apb(b).lane_rd(lane, PK_LN_LIVE_TX);
    swapped += b.h.update_swaps() != swaps0;
    const AfeCodes* before = log.at(ref);
    if (!b.h.check(before != nullptr, "%s: no codes logged for the REF at %lld", test,
                   static_cast<long long>(ref))) {
      break;
    }
    ++checked;

    // Gaps in which the burst's lanes were probed
    bool moved = false;
    for (int64_t c = ref + 1; c < issue && !moved; ++c) {
      const AfeCodes* codes = log.at(c);
      if (!codes) continue;
      for (const auto& entry : rx_clocks) moved |= !codes->rx_equal(*before, entry.second);
      for (const auto& entry : tx_clocks) moved |= !codes->tx_equal(*before, entry.second);
    }
    probed += moved;

    for (const auto& entry : rx_clocks) {
      const AfeCodes* codes = log.at(entry.first);
      int             lane  = entry.second;
      uint32_t        live  = live_rx[lane];
      if (!b.h.check(codes != nullptr, "%s: no codes logged for clock %lld", test,
                     static_cast<long long>(entry.first))) {
        break;
      }
      bool as_before = codes->rx_equal(*before, lane);
      bool as_live   = codes->rx_pi[lane] == (PK_LN_RX_PHASE(live) & 63) &&
                     codes->upper[lane] == PK_LN_RX_UPPER(live) &&
                     codes->lower[lane] == PK_LN_RX_LOWER(live);
      if (as_before || as_live || ++wrong > kReportLimit) continue;
      b.h.fail("%s: %s at tRFC after the REF at %lld: lane %d samples in clock %lld at pi %d "
               "thresholds %d/%d, before the REF %d %d/%d, live now %u %u/%u",
               test, name, static_cast<long long>(ref), lane, static_cast<long long>(entry.first),
               codes->rx_pi[lane], codes->upper[lane], codes->lower[lane], before->rx_pi[lane],
               before->upper[lane], before->lower[lane], PK_LN_RX_PHASE(live) & 63,
               PK_LN_RX_UPPER(live), PK_LN_RX_LOWER(live));
    }
    for (const auto& entry : tx_clocks) {
      const AfeCodes* codes = log.at(entry.first);
      int             lane  = entry.second;
      if (!b.h.check(codes != nullptr, "%s: no codes logged for clock %lld", test,
                     static_cast<long long>(entry.first))) {
        break;
      }
      bool as_before = codes->tx_equal(*before, lane);
      bool as_live   = codes->tx_pi[lane] == (PK_LN_TX_PHASE(live_tx[lane]) & 63);
      if (as_before || as_live || ++wrong > kReportLimit) continue;
      b.h.fail("%s: WR at tRFC after the REF at %lld: lane %d word of clock %lld at tx pi %d, "
               "before the REF %d, live now %u",
               test, static_cast<long long>(ref), lane, static_cast<long long>(entry.first),
               codes->tx_pi[lane], before->tx_pi[lane], PK_LN_TX_PHASE(live_tx[lane]) & 63);
    }
  }
  ctrl.config().traffic = false;
  ctrl.drain();
  b.h.note("%s: %s as the first burst after %d gaps: %d checked, %d of them with its lanes "
           "probed in the gap, %d not at tRFC, %d with a swap in between",
           test, name, gaps, checked, probed, late, swapped);
  b.h.check(probed >= checked / 4, "%s: the burst's lanes were probed in only %d of %d gaps", test,
            probed, checked);
  b.h.check(wrong == 0, "%s: %d lane codes met by a %s at tRFC were neither the settings before "
                        "the REF nor live",
            test, wrong, name);
  b.h.check(checked >= gaps / 2, "%s: only %d of %d gaps checked with a %s at tRFC", test, checked,
            gaps, name);
  return checked;
}

int test_track_rl16(const TestArgs& args) {
  const char* test = "track_rl16";
  Bench       b(args);
  CodeLog     log;
  b.h.add_monitor([&] { log.push(b.now(), b.h.codes()); });
  if (!bring_up(b, {4, 16, 2, 4}, test)) return b.h.errors();
  b.h.check(b.h.timing().trfc == 160, "%s: tRFC %d, the default is 160", test, b.h.timing().trfc);

  Controller& ctrl = b.h.ctrl();
  for (uint32_t i = 0; i < 16; ++i) ctrl.write(0x300000u + 64u * i, ctrl.random_burst());
  ctrl.drain();
  b.h.run(64);

  plan_drift(b, 80000);
  Counts before = b.counts();
  b.h.set_watchdog(200000);
  uint32_t fresh = 0x380000u;
  run_first_bursts(b, log, kOpRd, 30, fresh, test);
  run_first_bursts(b, log, kOpWr, 30, fresh, test);
  uint64_t swaps = b.h.update_swaps() - before.swaps;
  b.h.note("%s: %llu tracking requests, %llu swaps", test,
           static_cast<unsigned long long>(b.h.update_requests() - before.requests),
           static_cast<unsigned long long>(swaps));
  b.h.check(swaps > 0, "%s: the tracker made no update at RL 16", test);
  b.h.check(ctrl.mismatches() == 0, "%s: %llu reads differ from the written data", test,
            static_cast<unsigned long long>(ctrl.mismatches()));
  check_quiet_irq(b, test);
  b.h.finish();
  return b.h.errors();
}

// ============================================================================
// track_flags_reset
// ============================================================================
// The slice is restored with one lane's upper threshold 5 codes from code
// 127 and another lane's read phase 12 steps off its eye centre, at D_FLOOR
// 15 and RANGE 0, with edges on those two parameters only. The first lane
// must raise its limit flag and the second its clamp flag, and no other lane
// either. The slice is then reset with both flags set, and both must read
// zero afterwards. The tracker checker compares each flag with the lane's
// state in every clock from the first one out of reset.
int test_track_flags_reset(const TestArgs& args) {
  const char* test = "track_flags_reset";
  Bench       b(args);
  Channel&    ch    = channel(b);
  const int   up    = static_cast<int>(args.seed % kDqLanes);
  const int   off   = (up + 5) % kDqLanes;
  const int   gate  = b.h.default_gate();
  const int   shift = 12;

  b.h.reset();
  b.h.program_timing();
  apb(b).wr(PK_REG_IRQ_ENABLE, kIrqAll);
  apb(b).wr(PK_REG_TRACK, PK_TRACK(1, 1, 3, 15, 0));

  // Settings at the channel's centres but for the two lanes
  std::array<LaneRestore, kRxLanes> lanes = b.h.analytic_restore(gate);
  lanes[up].upper       = 122;
  lanes[off].read_phase += shift;
  const int half        = static_cast<int>(std::lround(ch.rx_eye(off).width_ui() * 32.0));
  apb(b).lane_wr(up, PK_LN_EDGE_THR, PK_LN_EDGE_THR_V(117, 127, 0, 0));
  apb(b).lane_wr(off, PK_LN_EDGE_RX,
                 PK_LN_EDGE_RX_V(lanes[off].read_phase - half, lanes[off].read_phase + half));
  b.h.restore(lanes, gate);
  b.h.note("%s: lane %d upper threshold %d, lane %d read phase %d with edges %d apart, centre "
           "%.1f",
           test, up, lanes[up].upper, off, lanes[off].read_phase, 2 * half,
           ch.read_phase_centre(off, b.h.timing().rl, gate));

  // Both flags from the first gaps that probe the two parameters
  uint32_t      clamp = 0, limit = 0;
  const int64_t start = b.now();
  while (b.now() < start + 30000) {
    b.h.run(200);
    clamp = apb(b).rd(PK_REG_LANE_CLAMP);
    limit = apb(b).rd(PK_REG_LANE_LIMIT);
    if (((clamp >> off) & 1u) && ((limit >> up) & 1u)) break;
  }
  uint32_t irq      = apb(b).rd(PK_REG_IRQ_STATUS);
  uint32_t stat_up  = apb(b).lane_rd(up, PK_LN_LANE_STAT);
  uint32_t stat_off = apb(b).lane_rd(off, PK_LN_LANE_STAT);
  b.h.note("%s: LANE_CLAMP 0x%05x, LANE_LIMIT 0x%05x, IRQ_STATUS 0x%03x after %lld clocks", test,
           clamp, limit, irq, static_cast<long long>(b.now() - start));
  b.h.check(clamp == (1u << off), "%s: LANE_CLAMP 0x%05x, expected lane %d only", test, clamp,
            off);
  b.h.check(limit == (1u << up), "%s: LANE_LIMIT 0x%05x, expected lane %d only", test, limit, up);
  b.h.check((stat_up & PK_LN_STAT_LIMIT) && (stat_off & PK_LN_STAT_CLAMP),
            "%s: LANE_STAT 0x%03x of lane %d and 0x%03x of lane %d without their flags", test,
            stat_up, up, stat_off, off);
  b.h.check((irq & (PK_IRQ_CLAMP | PK_IRQ_LIMIT)) == (PK_IRQ_CLAMP | PK_IRQ_LIMIT),
            "%s: IRQ_STATUS 0x%03x without CLAMP and LIMIT", test, irq);

  // Reset with both flags set
  b.h.reset();
  clamp = apb(b).rd(PK_REG_LANE_CLAMP);
  limit = apb(b).rd(PK_REG_LANE_LIMIT);
  b.h.check(clamp == 0 && limit == 0, "%s: LANE_CLAMP 0x%05x, LANE_LIMIT 0x%05x after the reset",
            test, clamp, limit);
  for (int lane = 0; lane < kRxLanes; ++lane) {
    uint32_t stat = apb(b).lane_rd(lane, PK_LN_LANE_STAT);
    b.h.check(!(stat & (PK_LN_STAT_CLAMP | PK_LN_STAT_LIMIT)),
              "%s: lane %d LANE_STAT 0x%03x with a tracker flag after the reset", test, lane, stat);
  }
  irq = apb(b).rd(PK_REG_IRQ_STATUS);
  b.h.check(irq == 0, "%s: IRQ_STATUS 0x%03x after the reset", test, irq);
  b.h.finish();
  return b.h.errors();
}

}  // namespace

const std::vector<TestInfo>& trk_tests() {
  static const std::vector<TestInfo> list = {
      {"track_drift", test_track_drift, false},
      {"track_drift_max", test_track_drift_max, false},
      {"train_latency", test_train_latency, false},
      {"track_restore", test_track_restore, false},
      {"track_range", test_track_range, false},
      {"track_wrap", test_track_wrap, false},
      {"track_gap_step", test_track_gap_step, false},
      {"track_rl16", test_track_rl16, false},
      {"track_flags_reset", test_track_flags_reset, false},
  };
  return list;
}

}  // namespace pk

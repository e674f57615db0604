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
#include "eye.h"
#include "harness.h"
#include "pk_regs.h"
#include "tests.h"
#include "tlm.h"

namespace pk {

const std::vector<TestInfo>& eye_tests();

namespace {

using namespace eye;

// Bursts a point of the scans that read a whole eye map, 15 unless the run
// gives +soak=N. A shortened scan keeps every check of the full one, so N
// must be at least 4, below which the edges are not checked.
int map_bursts(Harness& h, const TestArgs& args, const char* test) {
  const int bursts = static_cast<int>(soak_length(args, 15));
  h.check(bursts >= 4 && bursts <= 15, "%s: +soak=%d bursts a point, 4 to 15 allowed", test,
          bursts);
  return std::min(15, std::max(4, bursts));
}

// ============================================================================
// eye_scan
// ============================================================================
// Upper and then lower eye of one lane after training, under 70% traffic.
int test_eye_scan(const TestArgs& args) {
  const char* test = "eye_scan";
  Harness     h(HarnessConfig::seeded(args.seed));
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
  Harness     h(HarnessConfig::seeded(args.seed));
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
  upper.bursts       = map_bursts(h, args, test);
  upper.act          = nullptr;
  ScanOutcome later  = run_scan(h, watch, upper, test);
  if (later.ended) {
    check_settings_kept(h, settings, test, "after the later scan");
    check_scan(h, read_ram(h),
               model_scan(h, lane, false, upper.bursts, settings.live_rx[lane]), test);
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
  Harness     h(HarnessConfig::seeded(args.seed));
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
  const int bursts = map_bursts(h, args, test);
  apb.wr(PK_REG_EYE_CFG, eye_cfg(other, true, bursts));
  ctrl.config().grant = Grant::Prompt;
  ScanRequest request;
  request.lane         = other;
  request.lower        = true;
  request.bursts       = bursts;
  request.start        = false;
  request.first_window = waiting;
  ScanOutcome outcome  = requested ? run_scan(h, watch, request, test) : ScanOutcome();
  if (outcome.ended) {
    check_settings_kept(h, settings, test, "after the later scan");
    check_scan(h, read_ram(h), model_scan(h, other, true, bursts, settings.live_rx[other]), test);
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
  Harness     h(HarnessConfig::seeded(args.seed));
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
  Harness     h(HarnessConfig::seeded(args.seed));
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
  const int bursts = map_bursts(h, args, test);
  apb.wr(PK_REG_EYE_CFG, eye_cfg(lane, false, bursts));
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
  bool finished = h.run_until([&] { return watch.windows[scan].done(); }, scan_limit(h, bursts));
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
  check_scan(h, read_ram(h), model_scan(h, lane, false, bursts, settings.live_rx[lane]), test);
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
  Harness     h(HarnessConfig::seeded(args.seed));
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
  if (!h.train(test, 600000, 420000)) return h.errors();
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

// ============================================================================
// tests_cov.cpp : eye-scan and update-window corner tests
// ============================================================================
#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <functional>
#include <memory>
#include <random>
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

const std::vector<TestInfo>& cov_tests();

namespace {

using namespace eye;

constexpr int      kTypeTrack = 0;
constexpr uint32_t kIrqAll    = 0x7FFu;

// Position of the first DRAM command of an op in a clock range, or -1
int find_command(Harness& h, int op, int64_t from, int64_t to) {
  const std::vector<DramCommand>& log = h.dram().commands();
  for (size_t i = 0; i < log.size(); ++i) {
    if (log[i].op == op && log[i].clock > from && log[i].clock <= to) return static_cast<int>(i);
  }
  return -1;
}

// Target 1 on the passed lanes, with the worst error of each kind printed
void check_target(Harness& h, uint32_t pass, const char* test, const char* what) {
  TrainedError error = h.check_trained(test, pass);
  h.note("%s: %s, read phase %.2f, write phase %.2f, upper %.2f, lower %.2f", test, what,
         error.worst[kReadPhase], error.worst[kWritePhase], error.worst[kUpperCode],
         error.worst[kLowerCode]);
}

// DRAM clocks of the controller's REF, from the DFI inputs it drives
class ControllerRefs {
 public:
  explicit ControllerRefs(Harness& h) : h_(h) {
    h.add_monitor([this] {
      if (h_.dut().dfi_cmd_valid && h_.dut().dfi_cmd_op == kOpRef) {
        clocks_.insert(static_cast<int64_t>(h_.now()) + h_.timing().dfi_to_dram());
      }
    });
  }

  // Last REF the slice issued at or before a DRAM clock, or -1
  int64_t last_slice_ref(int64_t upto) const {
    int64_t last = -1;
    for (int64_t clock : h_.dram().refresh_clocks()) {
      if (clock <= upto && !clocks_.count(clock)) last = clock;
    }
    return last;
  }

 private:
  Harness&          h_;
  std::set<int64_t> clocks_;
};

// A command the controller drives in the clock of the fall reaches the DRAM
// no sooner than tRFC after the slice's last REF
void check_ref_end(Harness& h, const ControllerRefs& refs, int64_t fall, const char* test,
                   const char* what, int& held) {
  int64_t delay = h.timing().dfi_to_dram();
  int64_t last  = refs.last_slice_ref(fall + delay);
  h.note("%s: %s, request fell at %lld, the slice's last REF at DRAM clock %lld", test, what,
         static_cast<long long>(fall), static_cast<long long>(last));
  h.check(last < 0 || fall + delay >= last + h.timing().trfc,
          "%s: %s, request fell at %lld, a controller command then reaches the DRAM %lld clocks "
          "after the slice's REF of DRAM clock %lld, tRFC %d",
          test, what, static_cast<long long>(fall), static_cast<long long>(fall + delay - last),
          static_cast<long long>(last), h.timing().trfc);
  if (last >= 0 && fall + delay < last + h.timing().trfc + 8) ++held;
}

// ============================================================================
// eye_scan_command
// ============================================================================
// A controller RD inside a granted eye-scan window breaks the bus rules. It
// is passed to the DRAM and flagged, and the scan starts again from its first
// point, so the window still ends with every point scanned once after it.
int test_eye_scan_command(const TestArgs& args) {
  const char* test = "eye_scan_command";
  Harness     h(HarnessConfig::seeded(args.seed));
  EyeWatch    watch(h);
  if (!train_from_reset(h, test)) return h.errors();
  Apb&        apb   = h.apb();
  Controller& ctrl  = h.ctrl();
  const int   lane  = static_cast<int>((args.seed * 5 + 2) % kRxLanes);
  const bool  lower = (args.seed & 1) != 0;
  const char* eye   = lower ? "lower" : "upper";
  apb.wr(PK_REG_IRQ_ENABLE, PK_IRQ_EYE_DONE | PK_IRQ_PROTO);

  // Data for the RD, written before the scan
  const uint32_t kAddress = 0x20000u;
  ctrl.write(kAddress, ctrl.random_burst());
  h.check(ctrl.drain(), "%s: write before the scan not drained", test);
  h.run(200);
  apb.wr(PK_REG_PROTO, 0xFFFFFFFFu);
  h.check(apb.rd(PK_REG_PROTO) == 0, "%s: PROTO 0x%x before the scan", test,
          apb.rd(PK_REG_PROTO));

  // One RD about a quarter of the way into the scan. The controller's
  // refresh is held meanwhile, so that the RD is its only command.
  Settings    settings = read_settings(h);
  uint64_t    reads    = ctrl.reads();
  ScanRequest request;
  request.lane         = lane;
  request.lower        = lower;
  request.bursts       = 1;
  request.check_result = false;
  request.act_after    = 60000;
  request.act          = [&] {
    CtrlConfig& config = ctrl.config();
    config.refresh     = false;
    config.ignore_ack  = true;
    ctrl.read(kAddress);
    h.run_until([&] { return ctrl.reads() > reads; }, 64);
    config.ignore_ack = false;
    config.refresh    = true;
  };
  ScanOutcome outcome = run_scan(h, watch, request, test);
  if (!outcome.ended) return h.errors();
  const EyeWatch::Window& window = watch.windows[static_cast<size_t>(outcome.window)];
  h.check(outcome.act_clock >= 0 && ctrl.reads() == reads + 1,
          "%s: controller RD not issued in the window (%llu RD)", test,
          static_cast<unsigned long long>(ctrl.reads() - reads));

  // The RD on the DRAM port, then one whole scan after it
  int64_t end       = window.fall + h.timing().dfi_to_dram();
  int     rd        = find_command(h, kOpRd, window.grant, end);
  int     rd_count  = h.dram().count_commands(kOpRd, window.grant, end);
  int     before_rd = 0, after_rd = 0;
  if (rd >= 0) {
    int64_t at = h.dram().commands()[static_cast<size_t>(rd)].clock;
    for (size_t i = 0; i < h.dram().commands().size(); ++i) {
      const DramCommand& command = h.dram().commands()[i];
      if (command.op != kOpRdtr || command.clock <= window.grant || command.clock > end) continue;
      if (static_cast<int>(i) < rd) ++before_rd;
      else ++after_rd;
    }
    h.note("%s: controller RD at DRAM clock %lld, %d RDTR before it and %d after it", test,
           static_cast<long long>(at), before_rd, after_rd);
  }
  h.check(rd_count == 1, "%s: %d controller RD on the DRAM port in the window, expected 1", test,
          rd_count);
  h.check(before_rd > 0, "%s: no RDTR before the controller RD, the scan had not started", test);
  h.check(after_rd == kPoints * request.bursts,
          "%s: %d RDTR after the controller RD, expected a whole scan of %d points x %d bursts",
          test, after_rd, kPoints, request.bursts);

  // Flagged as a bus-rule break
  uint32_t proto = apb.rd(PK_REG_PROTO);
  h.note("%s: PROTO 0x%x, IRQ_STATUS 0x%03x, EYE_STATUS 0x%x", test, proto, outcome.irq_status,
         outcome.eye_status);
  h.check(proto & PK_PROTO_CMD_OWNED, "%s: PROTO 0x%x, bit 0 not set by the RD in the window", test,
          proto);
  h.check(outcome.irq_status & PK_IRQ_PROTO, "%s: IRQ_STATUS 0x%03x without PROTO", test,
          outcome.irq_status);

  // A complete scan with every point as the model gives it
  h.check(PK_EYE_RESULT(outcome.eye_status) == PK_EYE_RESULT_COMPLETE,
          "%s: EYE_STATUS 0x%x, RESULT %u, expected complete", test, outcome.eye_status,
          PK_EYE_RESULT(outcome.eye_status));
  h.check(PK_EYE_LANE(outcome.eye_status) == static_cast<uint32_t>(lane) &&
              ((outcome.eye_status & PK_EYE_LOWER) != 0) == lower,
          "%s: EYE_STATUS 0x%x, lane %d %s eye requested", test, outcome.eye_status, lane, eye);
  h.check(static_cast<int>(watch.pi_seen.size()) == kPhases &&
              static_cast<int>(watch.code_seen.size()) == kCodes,
          "%s: scanned lane %d showed %zu RX PI codes and %zu %s codes, expected 64 and 128", test,
          lane, watch.pi_seen.size(), watch.code_seen.size(), eye);
  check_settings_kept(h, settings, test, "after the scan");
  check_scan(h, read_ram(h), model_scan(h, lane, lower, request.bursts, settings.live_rx[lane]),
             test);
  h.check(ctrl.drain(), "%s: controller reads not all returned", test);
  h.finish();
  return h.errors();
}

// ============================================================================
// eye_scan_late_dead
// ============================================================================
// EYE_START for a healthy lane while a retrain waits for its grant. The lane
// is closed before the grant, so the retrain marks it dead, and the scan
// request raised after the retrain is refused at its grant.
int test_eye_scan_late_dead(const TestArgs& args) {
  const char* test = "eye_scan_late_dead";
  Harness     h(HarnessConfig::seeded(args.seed));
  EyeWatch    watch(h);
  if (!train_from_reset(h, test)) return h.errors();
  Apb&        apb  = h.apb();
  Controller& ctrl = h.ctrl();
  const int   lane = static_cast<int>((args.seed * 7 + 1) % kDqLanes);
  apb.wr(PK_REG_IRQ_ENABLE, PK_IRQ_EYE_DONE | PK_IRQ_TRAIN_DONE | PK_IRQ_DEAD_LANE);
  h.check(apb.rd(PK_REG_LANE_PASS) == kAllLanes && apb.rd(PK_REG_LANE_DEAD) == 0,
          "%s: LANE_PASS 0x%05x LANE_DEAD 0x%05x after training", test, apb.rd(PK_REG_LANE_PASS),
          apb.rd(PK_REG_LANE_DEAD));
  EyeMap old_map = read_ram(h);

  // Grants come 1,500 clocks after each request, so the registers can be
  // read between the retrain and the scan's grant
  apb.wr(PK_REG_PHYUPD, PK_PHYUPD(3000, 64, 4));
  ctrl.config().resp_timeout = 3000;
  ctrl.config().grant        = Grant::Late;
  ctrl.config().grant_delay  = 1500;
  h.run(200);

  // Retrain requested, then EYE_START while it waits
  size_t from = watch.windows.size();
  apb.wr(PK_REG_CTRL, PK_CTRL_TRAIN_START);
  bool requested = h.run_until([&] { return watch.find(kTypeRetrain, from) >= 0; }, 5000);
  if (!h.check(requested, "%s: no retrain request after TRAIN_START", test)) return h.errors();
  size_t retrain = static_cast<size_t>(watch.find(kTypeRetrain, from));
  apb.wr(PK_REG_EYE_CFG, eye_cfg(lane, false, 1));
  apb.wr(PK_REG_IRQ_STATUS, 0xFFFFFFFFu);
  apb.wr(PK_REG_CTRL, PK_CTRL_EYE_START);
  uint32_t status = apb.rd(PK_REG_EYE_STATUS);
  h.note("%s: EYE_START for lane %d with the retrain requested, EYE_STATUS 0x%x", test, lane,
         status);
  h.check((status & PK_EYE_PENDING) && PK_EYE_RESULT(status) == PK_EYE_RESULT_NONE,
          "%s: EYE_STATUS 0x%x after EYE_START, expected pending and no result", test, status);
  h.check(!watch.windows[retrain].granted(), "%s: retrain granted before the lane was closed",
          test);

  // The lane closes, and the retrain marks it dead
  h.channel().set_closed(lane, true);
  h.set_watchdog(1000000);
  bool ended = h.run_until([&] { return watch.windows[retrain].done(); }, 450000);
  if (!h.check(ended && watch.windows[retrain].granted(), "%s: retrain not granted and finished",
               test)) {
    return h.errors();
  }
  h.read_latency();
  h.set_eye_mask(1u << lane);
  uint32_t dead = apb.rd(PK_REG_LANE_DEAD);
  uint32_t pass = apb.rd(PK_REG_LANE_PASS);
  uint32_t irq  = apb.rd(PK_REG_IRQ_STATUS);
  h.note("%s: retrain %lld..%lld, LANE_DEAD 0x%05x, LANE_PASS 0x%05x, IRQ_STATUS 0x%03x", test,
         static_cast<long long>(watch.windows[retrain].rise),
         static_cast<long long>(watch.windows[retrain].fall), dead, pass, irq);
  h.check(dead == (1u << lane) && pass == (kAllLanes & ~(1u << lane)),
          "%s: LANE_DEAD 0x%05x LANE_PASS 0x%05x after the retrain, lane %d closed", test, dead,
          pass, lane);
  h.check(irq & PK_IRQ_DEAD_LANE, "%s: DEAD_LANE not raised by the retrain", test);
  int early = watch.find(kTypeEye, from);
  h.check(early < 0 || early > static_cast<int>(retrain),
          "%s: eye-scan request raised before the retrain ended", test);

  // The waiting request rises and is refused at its grant
  Settings settings = read_settings(h);
  AfeCodes codes    = h.codes();
  apb.wr(PK_REG_IRQ_STATUS, 0xFFFFFFFFu);
  bool raised = h.run_until([&] { return watch.find(kTypeEye, from) >= 0; }, 20000);
  if (!h.check(raised, "%s: no eye-scan request within 20,000 clocks of the retrain", test)) {
    return h.errors();
  }
  size_t scan = static_cast<size_t>(watch.find(kTypeEye, from));
  status      = apb.rd(PK_REG_EYE_STATUS);
  h.check((status & PK_EYE_PENDING) && PK_EYE_RESULT(status) == PK_EYE_RESULT_NONE,
          "%s: EYE_STATUS 0x%x while the request waits for its grant", test, status);
  bool closed = h.run_until([&] { return watch.windows[scan].done(); }, 6000);
  if (!h.check(closed && watch.windows[scan].granted(),
               "%s: eye-scan request not granted and ended", test)) {
    return h.errors();
  }
  const EyeWatch::Window& window = watch.windows[scan];
  h.note("%s: eye-scan request %lld, grant %lld, fall %lld", test,
         static_cast<long long>(window.rise), static_cast<long long>(window.grant),
         static_cast<long long>(window.fall));
  h.check(window.fall - window.grant <= 128 + h.timing().trfc,
          "%s: refused window held %lld clocks after its grant", test,
          static_cast<long long>(window.fall - window.grant));
  h.check(rdtr_between(h, window.rise, window.fall + h.timing().cmd_delay) == 0,
          "%s: RDTR issued in the window refused at the grant", test);
  h.run(8);
  status          = apb.rd(PK_REG_EYE_STATUS);
  irq             = apb.rd(PK_REG_IRQ_STATUS);
  uint32_t busy   = apb.rd(PK_REG_STATUS);
  h.note("%s: after the window, EYE_STATUS 0x%x, IRQ_STATUS 0x%03x", test, status, irq);
  h.check(PK_EYE_RESULT(status) == PK_EYE_RESULT_REFUSED && !(status & PK_EYE_PENDING),
          "%s: EYE_STATUS 0x%x after the grant for the dead lane, expected refused", test, status);
  h.check(irq & PK_IRQ_EYE_DONE, "%s: EYE_DONE not raised by the refusal (0x%03x)", test, irq);
  h.check(!(busy & PK_STATUS_EYE_BUSY), "%s: STATUS 0x%x, EYE_BUSY after the refusal", test, busy);
  h.check(read_ram(h) == old_map, "%s: RAM changed by the scan refused at the grant", test);
  h.check(h.codes() == codes, "%s: AFE codes changed by the refused window", test);
  check_settings_kept(h, settings, test, "after the refused window");
  h.finish();
  return h.errors();
}

// ============================================================================
// update_deadline_write
// ============================================================================
// A controller that keeps issuing WR after granting a tracking window keeps
// the DQ and EDC lanes busy up to the deadline. The window ends there without
// a swap, and the retry, granted by a controller that keeps the rules, swaps
// the pending shadow in.
void apply_codes(AfeCodes& codes, int lane, const LaneRestore& s) {
  codes.rx_pi[lane] = static_cast<uint8_t>(s.read_phase & 63);
  codes.upper[lane] = static_cast<uint8_t>(s.upper);
  codes.lower[lane] = static_cast<uint8_t>(s.lower);
  if (lane < kTxLanes) codes.tx_pi[lane] = static_cast<uint8_t>(s.write_phase & 63);
}

// A setting a few steps and codes from the centre at which the eye is open
LaneRestore open_setting(Harness& h, std::mt19937_64& rng, int lane) {
  const LaneRestore& centre = h.restored()[lane];
  Channel&           ch     = h.channel();
  for (int attempt = 0; attempt < 40; ++attempt) {
    int  span = attempt < 20 ? 4 : 2;
    auto draw = [&] { return static_cast<int>(rng() % (2 * span + 1)) - span; };
    LaneRestore s = centre;
    s.read_phase += draw();
    s.upper += draw() / 2;
    s.lower += draw() / 2;
    if (lane < kTxLanes) s.write_phase += draw();
    bool open = ch.rx_open(lane, s.read_phase, h.timing().rl, h.restored_gate(), s.upper, s.lower) &&
                (lane >= kTxLanes || ch.tx_open(lane, s.write_phase));
    bool moved = s.read_phase != centre.read_phase || s.upper != centre.upper ||
                 s.lower != centre.lower || s.write_phase != centre.write_phase;
    if (open && moved) return s;
  }
  return centre;
}

int test_update_deadline_write(const TestArgs& args) {
  const char*     test = "update_deadline_write";
  Harness         h(HarnessConfig::seeded(args.seed));
  EyeWatch        watch(h);
  Apb&            apb  = h.apb();
  Controller&     ctrl = h.ctrl();
  std::mt19937_64 rng(args.seed * 6151 + 3);
  h.reset();
  h.program_timing();
  h.disable_tracking();
  h.restore_analytic();
  apb.wr(PK_REG_IRQ_ENABLE, kIrqAll);
  const int kTimeout = 256, kAck = 4, kBackoff = 300, kWrites = 120;
  apb.wr(PK_REG_PHYUPD_TIME, PK_PHYUPD_TIME(kBackoff, 16));
  const int     trfc = h.timing().trfc, trefi = h.timing().trefi;
  const int64_t delay = h.timing().dfi_to_dram();

  // WR from the rise of the armed request on, one a clock to fresh addresses
  bool     armed = false;
  uint32_t base  = 0x200000u;
  h.add_monitor([&] {
    if (!armed || !h.phyupd_req()) return;
    armed = false;
    for (int i = 0; i < kWrites; ++i) {
      ctrl.write(base + 64u * static_cast<uint32_t>(i), ctrl.random_burst());
    }
  });

  const int deadlines[] = {64, 20};
  for (int deadline : deadlines) {
    apb.wr(PK_REG_PHYUPD, PK_PHYUPD(kTimeout, deadline, kAck));
    ctrl.config().resp_timeout = kTimeout;
    ctrl.config().ack_latency  = kAck;

    // Away from refresh, so that no controller REF falls in the window
    h.run_until(
        [&] {
          std::vector<int64_t> refs  = h.dram().refresh_clocks();
          int64_t              last  = refs.empty() ? 0 : refs.back() - delay;
          int64_t              since = static_cast<int64_t>(h.now()) - last;
          return since > trfc + 20 && since < trefi - 400 && !h.phyupd_req();
        },
        static_cast<uint64_t>(2 * trefi));

    // Overrides on two lanes
    AfeCodes         before = h.codes(), expect = h.codes();
    std::vector<int> lanes;
    for (int n = 0; n < 2; ++n) {
      int lane = static_cast<int>((args.seed + 7 * n + 3 * deadline) % kDqLanes);
      LaneRestore next = open_setting(h, rng, lane);
      apb.lane_wr(lane, PK_LN_SHADOW_RX, PK_LN_RX(next.read_phase, next.upper, next.lower));
      apb.lane_wr(lane, PK_LN_SHADOW_TX, static_cast<uint32_t>(next.write_phase));
      apply_codes(expect, lane, next);
      lanes.push_back(lane);
    }
    Settings settings = read_settings(h);
    apb.wr(PK_REG_PROTO, 0xFFFFFFFFu);
    apb.wr(PK_REG_IRQ_STATUS, 0xFFFFFFFFu);

    // Late grant, then WR on through the window
    ctrl.config().grant       = Grant::Late;
    ctrl.config().grant_delay = 2;
    ctrl.config().ignore_ack  = true;
    uint64_t writes = ctrl.writes();
    size_t   index  = watch.windows.size();
    armed           = true;
    apb.wr(PK_REG_CTRL, PK_CTRL_UPDATE_REQ);
    bool ended = h.run_until(
        [&] { return watch.windows.size() > index && watch.windows[index].done(); }, 2000);
    ctrl.config().ignore_ack = false;
    ctrl.config().grant      = Grant::Prompt;
    armed                    = false;
    if (!h.check(ended, "%s: deadline %d: no window requested and ended", test, deadline)) break;

    // Commands of the window counted once they have left the delay line
    const EyeWatch::Window& window = watch.windows[index];
    h.run(kAck + 4);
    int wr = h.dram().count_commands(kOpWr, window.grant + delay - 1, window.fall + delay);
    int rd = h.dram().count_commands(kOpRd, window.rise + delay - 1, window.fall + delay);
    h.note("%s: deadline %d: request %lld, grant %lld, fall %lld, %d WR and %d RD in the window",
           test, deadline, static_cast<long long>(window.rise),
           static_cast<long long>(window.grant), static_cast<long long>(window.fall), wr, rd);
    h.check(window.type == kTypeTrack && window.granted(), "%s: deadline %d: type %d granted %d",
            test, deadline, window.type, window.granted());
    h.check(wr >= deadline && rd == 0,
            "%s: deadline %d: %d WR and %d RD between the grant and the fall, expected WR only "
            "in every clock",
            test, deadline, wr, rd);
    h.check(window.fall == window.grant + deadline + 1,
            "%s: deadline %d: request fell at %lld, expected %lld, the clock after the deadline",
            test, deadline, static_cast<long long>(window.fall),
            static_cast<long long>(window.grant + deadline + 1));
    h.check(h.codes() == before, "%s: deadline %d: AFE codes changed by a window without a swap",
            test, deadline);
    uint32_t irq   = apb.rd(PK_REG_IRQ_STATUS);
    uint32_t proto = apb.rd(PK_REG_PROTO);
    h.note("%s: deadline %d: IRQ_STATUS 0x%03x, PROTO 0x%x", test, deadline, irq, proto);
    h.check(irq & PK_IRQ_UPD_DEADLINE, "%s: deadline %d: IRQ_STATUS 0x%03x without UPD_DEADLINE",
            test, deadline, irq);
    h.check((proto & PK_PROTO_CMD_OWNED) && (irq & PK_IRQ_PROTO),
            "%s: deadline %d: PROTO 0x%x, IRQ_STATUS 0x%03x, expected bit 0 and the PROTO "
            "interrupt",
            test, deadline, proto, irq);
    check_settings_kept(h, settings, test, "after the window without a swap");

    // Retry after the quiet interval and BACKOFF, granted and swapped
    h.expect_swap(expect);
    bool retried = h.run_until(
        [&] { return watch.windows.size() > index + 1 && watch.windows[index + 1].done(); },
        static_cast<uint64_t>(kAck + kBackoff + 600));
    if (!h.check(retried, "%s: deadline %d: no retry after the window", test, deadline)) break;
    const EyeWatch::Window& retry = watch.windows[index + 1];
    int64_t                 gap   = retry.rise - window.fall;
    h.note("%s: deadline %d: retry %lld clocks after the fall, grant %lld, fall %lld", test,
           deadline, static_cast<long long>(gap), static_cast<long long>(retry.grant),
           static_cast<long long>(retry.fall));
    h.check(gap >= kAck + kBackoff - 1 && gap <= kAck + kBackoff + 2,
            "%s: deadline %d: retry %lld clocks after the fall, ACK_LATENCY + BACKOFF = %d", test,
            deadline, static_cast<long long>(gap), kAck + kBackoff);
    h.check(retry.type == kTypeTrack && retry.granted(), "%s: deadline %d: retry type %d granted %d",
            test, deadline, retry.type, retry.granted());
    h.check(h.codes() == expect, "%s: deadline %d: overrides not swapped in by the retry", test,
            deadline);
    Settings after = read_settings(h);
    for (int lane : lanes) {
      h.check(after.live_rx[lane] == settings.shadow_rx[lane] &&
                  after.live_tx[lane] == settings.shadow_tx[lane] &&
                  after.prev_rx[lane] == settings.live_rx[lane] &&
                  after.prev_tx[lane] == settings.live_tx[lane],
              "%s: deadline %d: lane %d live 0x%08x/%u, previous 0x%08x/%u after the swap, "
              "expected 0x%08x/%u and 0x%08x/%u",
              test, deadline, lane, after.live_rx[lane], after.live_tx[lane], after.prev_rx[lane],
              after.prev_tx[lane], settings.shadow_rx[lane], settings.shadow_tx[lane],
              settings.live_rx[lane], settings.live_tx[lane]);
    }

    // Every write of the window reads back
    h.check(ctrl.drain(), "%s: deadline %d: writes not drained", test, deadline);
    uint64_t checked = ctrl.reads_checked();
    for (int i = 0; i < kWrites; ++i) ctrl.read(base + 64u * static_cast<uint32_t>(i));
    h.check(ctrl.drain(), "%s: deadline %d: reads not drained", test, deadline);
    h.check(ctrl.writes() - writes == static_cast<uint64_t>(kWrites) &&
                ctrl.reads_checked() - checked == static_cast<uint64_t>(kWrites),
            "%s: deadline %d: %llu WR issued and %llu of %d reads checked", test, deadline,
            static_cast<unsigned long long>(ctrl.writes() - writes),
            static_cast<unsigned long long>(ctrl.reads_checked() - checked), kWrites);
    base += 0x10000u;
  }
  h.finish();
  return h.errors();
}

// ============================================================================
// Aborts at a chosen point
// ============================================================================
// RDTR on the DRAM port counted from a clock on, one pass over new entries
class RdtrCount {
 public:
  RdtrCount(Harness& h, int64_t from) : h_(h), from_(from) {}

  int count() {
    const std::vector<DramCommand>& log = h_.dram().commands();
    for (; next_ < log.size(); ++next_) {
      if (log[next_].op == kOpRdtr && log[next_].clock > from_) ++count_;
    }
    return count_;
  }

 private:
  Harness& h_;
  int64_t  from_;
  size_t   next_  = 0;
  int      count_ = 0;
};

struct AbortRun {
  bool     ended       = false;
  int64_t  grant       = -1;
  int64_t  fall        = -1;
  int64_t  abort_clock = -1;
  int      rdtr        = 0;  // in the whole window
  uint32_t eye_status  = 0;
  uint32_t irq_status  = 0;
};

// EYE_START, the grant, then EYE_ABORT once when() holds
AbortRun abort_when(Harness& h, EyeWatch& watch, uint32_t cfg, const std::function<bool()>& when,
                    uint64_t limit, const char* test) {
  AbortRun run;
  Apb&     apb = h.apb();
  apb.wr(PK_REG_EYE_CFG, cfg);
  apb.wr(PK_REG_IRQ_STATUS, 0xFFFFFFFFu);
  size_t first = watch.windows.size();
  apb.wr(PK_REG_CTRL, PK_CTRL_EYE_START);
  bool granted = h.run_until(
      [&] {
        int index = watch.find(kTypeEye, first);
        return index >= 0 && watch.windows[static_cast<size_t>(index)].granted();
      },
      4000);
  if (!h.check(granted, "%s: eye-scan request not raised and granted", test)) return run;
  size_t slot = static_cast<size_t>(watch.find(kTypeEye, first));
  run.grant   = watch.windows[slot].grant;
  bool due    = h.run_until([&] { return watch.windows[slot].done() || when(); }, limit);
  if (!h.check(due && !watch.windows[slot].done(), "%s: scan ended before the abort was due",
               test)) {
    return run;
  }
  apb.wr(PK_REG_CTRL, PK_CTRL_EYE_ABORT);
  run.abort_clock = static_cast<int64_t>(h.now());
  run.ended       = h.run_until([&] { return watch.windows[slot].done(); }, 2000);
  if (!h.check(run.ended, "%s: request still high 2,000 clocks after EYE_ABORT", test)) return run;
  run.fall = watch.windows[slot].fall;
  run.rdtr = rdtr_between(h, run.grant, run.fall + h.timing().dfi_to_dram());
  h.run(8);
  run.eye_status = apb.rd(PK_REG_EYE_STATUS);
  run.irq_status = apb.rd(PK_REG_IRQ_STATUS);

  // Outcome of an abort while the scan runs
  int64_t last_ref = -1000000;
  for (int64_t clock : h.dram().refresh_clocks()) {
    if (clock <= run.fall) last_ref = clock;
  }
  int64_t bound = std::max<int64_t>(run.abort_clock + 128, last_ref + h.timing().trfc + 2);
  h.check(run.fall <= bound, "%s: request fell %lld clocks after EYE_ABORT, at most %lld", test,
          static_cast<long long>(run.fall - run.abort_clock),
          static_cast<long long>(bound - run.abort_clock));
  h.check(PK_EYE_RESULT(run.eye_status) == PK_EYE_RESULT_ABORTED &&
              !(run.eye_status & PK_EYE_PENDING),
          "%s: EYE_STATUS 0x%x after EYE_ABORT, expected aborted", test, run.eye_status);
  h.check(run.irq_status & PK_IRQ_EYE_DONE, "%s: IRQ_STATUS 0x%03x without EYE_DONE", test,
          run.irq_status);
  return run;
}

// Points changed from the previous RAM: no more than the points finished
// before the abort, each consistent with the model
void check_stored(Harness& h, const EyeMap& old_map, const EyeMap& map, const ScanModel& model,
                  int finished, const char* test) {
  int changed = 0, wrong = 0, first_wrong = -1;
  for (int index = 0; index < kPoints; ++index) {
    if (map[static_cast<size_t>(index)] == old_map[static_cast<size_t>(index)]) continue;
    ++changed;
    double expected = model.expected[static_cast<size_t>(index)];
    int    count    = map[static_cast<size_t>(index)];
    if (((expected < kCleanBelow && count != 0) || (expected > kFailAbove && count == 0)) &&
        wrong++ == 0) {
      first_wrong = index;
    }
  }
  h.note("%s: %d points differ from the previous RAM, %d points finished before the abort", test,
         changed, finished);
  h.check(changed <= finished,
          "%s: %d points changed by a scan aborted with %d points finished, the point in "
          "progress stored",
          test, changed, finished);
  if (wrong) {
    h.fail("%s: %d changed points disagree with the model, first phase index %d code %d reads %d, "
           "expected %.2g",
           test, wrong, first_wrong / kCodes, first_wrong % kCodes,
           map[static_cast<size_t>(first_wrong)],
           model.expected[static_cast<size_t>(first_wrong)]);
  }
}

// ============================================================================
// eye_scan_abort_point
// ============================================================================
// EYE_ABORT written while the 15 RDTR of one point are issued, in the first
// point and in a later one. No further RDTR of that point, and the point in
// progress is not stored.
int test_eye_scan_abort_point(const TestArgs& args) {
  const char* test = "eye_scan_abort_point";
  Harness     h(HarnessConfig::seeded(args.seed));
  EyeWatch    watch(h);
  if (!train_from_reset(h, test)) return h.errors();
  Apb&      apb    = h.apb();
  const int lane   = static_cast<int>((args.seed * 3 + 4) % kRxLanes);
  const int bursts = 15;
  apb.wr(PK_REG_IRQ_ENABLE, PK_IRQ_EYE_DONE | PK_IRQ_PROTO);
  apb.wr(PK_REG_PROTO, 0xFFFFFFFFu);

  for (int point : {0, 200}) {
    Settings  settings = read_settings(h);
    AfeCodes  codes    = h.codes();
    EyeMap    old_map  = read_ram(h);
    ScanModel model    = model_scan(h, lane, false, bursts, settings.live_rx[lane]);
    watch.arm(lane, false, codes);

    // Abort once the point's first RDTR is on the DRAM port
    std::unique_ptr<RdtrCount> counter;
    int                        target = point * bursts + 1;
    AbortRun                   run    = abort_when(
        h, watch, eye_cfg(lane, false, bursts),
        [&] {
          if (!counter) {
            counter.reset(new RdtrCount(h, watch.windows.back().grant));
          }
          return counter->count() >= target;
        },
        scan_limit(h, bursts), test);
    if (!run.ended) break;
    h.note("%s: point %d: grant %lld, abort %lld, fall %lld, %d RDTR in the window", test, point,
           static_cast<long long>(run.grant), static_cast<long long>(run.abort_clock),
           static_cast<long long>(run.fall), run.rdtr);
    h.check(run.rdtr >= target && run.rdtr < (point + 1) * bursts,
            "%s: point %d: %d RDTR in the window, expected %d to %d with the point left unfinished",
            test, point, run.rdtr, target, (point + 1) * bursts - 1);
    check_stored(h, old_map, read_ram(h), model, point, test);
    h.check(h.codes() == codes, "%s: point %d: AFE codes after the abort differ from before", test,
            point);
    h.check(watch.foreign_changes == 0,
            "%s: point %d: the scan moved another lane or the other slicer", test, point);
    check_settings_kept(h, settings, test, "after the abort");
    h.run(2000);
  }
  uint32_t proto = apb.rd(PK_REG_PROTO);
  h.check(proto == 0, "%s: PROTO 0x%x after the aborted scans", test, proto);
  h.finish();
  return h.errors();
}

// ============================================================================
// eye_scan_settle
// ============================================================================
// SETTLE 15 at CMD_DELAY 1 and RL 4, longer than the command's flight, so the
// scanner waits after each probe change. Complete scans at BURSTS 1 and 3,
// then an abort inside one of those waits.
int test_eye_scan_settle(const TestArgs& args) {
  const char*  test = "eye_scan_settle";
  Harness      h(HarnessConfig::seeded(args.seed));
  EyeWatch     watch(h);
  SliceTiming& t = h.timing();
  t.cmd_delay    = 1;
  t.rl           = 4;
  t.wl           = 4;
  t.settle       = 15;
  if (!train_from_reset(h, test)) return h.errors();
  Apb&      apb  = h.apb();
  const int lane = static_cast<int>((args.seed * 9 + 6) % kRxLanes);
  apb.wr(PK_REG_IRQ_ENABLE, PK_IRQ_EYE_DONE);

  for (int bursts : {1, 3}) {
    Settings    settings = read_settings(h);
    ScanRequest request;
    request.lane   = lane;
    request.lower  = bursts == 3;
    request.bursts = bursts;
    ScanOutcome outcome = run_scan(h, watch, request, test);
    if (!outcome.ended) return h.errors();
    check_settings_kept(h, settings, test, "after the scan");
    check_scan(h, read_ram(h),
               model_scan(h, lane, request.lower, bursts, settings.live_rx[lane]), test);
    h.run(2000);
  }

  // Abort in the clocks between a probe change and the point's first RDTR
  Settings  settings = read_settings(h);
  AfeCodes  codes    = h.codes();
  EyeMap    old_map  = read_ram(h);
  ScanModel model    = model_scan(h, lane, false, 1, settings.live_rx[lane]);
  watch.arm(lane, false, codes);
  std::unique_ptr<RdtrCount> counter;
  int64_t                    change = -1;
  int                        before = 0;
  AfeCodes                   last   = codes;
  AbortRun                   run    = abort_when(
      h, watch, eye_cfg(lane, false, 1),
      [&] {
        if (!counter) counter.reset(new RdtrCount(h, watch.windows.back().grant));
        int  seen  = counter->count();
        bool moved = !h.codes().rx_equal(last, lane);
        last       = h.codes();
        if (seen < 100 || !moved) return false;
        change = static_cast<int64_t>(h.now());
        before = seen;
        return true;
      },
      scan_limit(h, 1), test);
  if (run.ended) {
    int after = rdtr_between(h, change, run.fall + h.timing().dfi_to_dram());
    h.note("%s: probe change at %lld after %d RDTR, EYE_ABORT at %lld, %d RDTR after the change",
           test, static_cast<long long>(change), before, static_cast<long long>(run.abort_clock),
           after);
    h.check(after == 0, "%s: %d RDTR after the probe change that EYE_ABORT followed", test, after);
    check_stored(h, old_map, read_ram(h), model, run.rdtr, test);
    h.check(h.codes() == codes, "%s: AFE codes after the abort differ from before", test);
    check_settings_kept(h, settings, test, "after the abort");
  }
  h.finish();
  return h.errors();
}

// ============================================================================
// eye_scan_low_phase
// ============================================================================
// A lane restored at a read phase below 32, so the scan's first phase
// indices saturate at read phase 0. The gate is one clock above the default
// to bring a read eye down to that phase.
int test_eye_scan_low_phase(const TestArgs& args) {
  const char* test = "eye_scan_low_phase";
  Harness     h(HarnessConfig::seeded(args.seed));
  EyeWatch    watch(h);
  const int   lane = static_cast<int>((args.seed * 5 + 3) % kRxLanes);
  h.channel().set_rx_skew(lane, 12.0 / 64.0 - 0.5);
  h.reset();
  h.program_timing();
  h.disable_tracking();
  int gate = h.timing().rl + 6;
  h.restore(h.analytic_restore(gate), gate);
  Apb& apb = h.apb();
  apb.wr(PK_REG_IRQ_ENABLE, PK_IRQ_EYE_DONE);

  Settings settings = read_settings(h);
  int      live     = static_cast<int>(PK_LN_RX_PHASE(settings.live_rx[lane]));
  h.note("%s: lane %d restored at read phase %d, gate %d, eye centre %.1f", test, lane, live, gate,
         h.channel().read_phase_centre(lane, h.timing().rl, gate));
  if (!h.check(live < 32, "%s: lane %d live read phase %d, not below 32", test, lane, live)) {
    return h.errors();
  }

  const int   bursts = 4;
  ScanRequest request;
  request.lane         = lane;
  request.bursts       = bursts;
  request.check_result = false;
  ScanOutcome outcome  = run_scan(h, watch, request, test);
  if (!outcome.ended) return h.errors();
  h.check(PK_EYE_RESULT(outcome.eye_status) == PK_EYE_RESULT_COMPLETE,
          "%s: EYE_STATUS 0x%x, RESULT %u, expected complete", test, outcome.eye_status,
          PK_EYE_RESULT(outcome.eye_status));
  h.check(outcome.rdtr == kPoints * bursts, "%s: %d RDTR in the window, expected %d", test,
          outcome.rdtr, kPoints * bursts);

  // Read phases 0 to live + 31 only, so no PI code of a phase below 0
  std::set<int> want;
  for (int p = 0; p < kPhases; ++p) want.insert(std::max(0, live - 32 + p) & 63);
  std::string seen;
  for (int pi : watch.pi_seen) seen += " " + std::to_string(pi);
  h.note("%s: %zu RX PI codes seen, expected %zu", test, watch.pi_seen.size(), want.size());
  h.check(watch.pi_seen == want, "%s: RX PI codes seen in the scan:%s, expected 0 to %d", test,
          seen.c_str(), live + 31);
  h.check(static_cast<int>(watch.code_seen.size()) == kCodes,
          "%s: %zu upper codes seen, expected 128", test, watch.code_seen.size());
  check_settings_kept(h, settings, test, "after the scan");
  check_scan(h, read_ram(h), model_scan(h, lane, false, bursts, settings.live_rx[lane]), test);
  h.finish();
  return h.errors();
}

// ============================================================================
// eye_scan_refresh
// ============================================================================
// tREFI 2 and tRFC 1 at CMD_DELAY 1 and RL 4. The slice refreshes every
// other clock while it owns the bus, so the 15 RDTR of a point are spread out
// and the first results return before the last RDTR of the point is issued.
int test_eye_scan_refresh(const TestArgs& args) {
  const char*    test = "eye_scan_refresh";
  Harness        h(HarnessConfig::seeded(args.seed));
  EyeWatch       watch(h);
  ControllerRefs refs(h);
  SliceTiming&   t = h.timing();
  t.cmd_delay      = 1;
  t.rl             = 4;
  t.wl             = 4;
  t.trefi          = 2;
  t.trfc           = 1;
  if (!train_from_reset(h, test)) return h.errors();
  Apb&      apb  = h.apb();
  const int lane = static_cast<int>((args.seed * 11 + 7) % kRxLanes);
  apb.wr(PK_REG_IRQ_ENABLE, PK_IRQ_EYE_DONE);

  Settings    settings = read_settings(h);
  ScanRequest request;
  request.lane   = lane;
  request.bursts = 15;
  ScanOutcome outcome = run_scan(h, watch, request, test);
  if (!outcome.ended) return h.errors();
  const EyeWatch::Window& window = watch.windows[static_cast<size_t>(outcome.window)];
  check_refresh(h, window.grant, window.fall, test);

  int held = 0;
  check_ref_end(h, refs, window.fall, test, "scan", held);
  check_settings_kept(h, settings, test, "after the scan");
  check_scan(h, read_ram(h), model_scan(h, lane, false, request.bursts, settings.live_rx[lane]),
             test);
  h.finish();
  return h.errors();
}

// ============================================================================
// train_all_dead
// ============================================================================
// Every lane closed before training. Each fails the read gate step, and
// training still ends with dfi_init_complete and TRAIN_DONE.
int test_train_all_dead(const TestArgs& args) {
  const char* test = "train_all_dead";
  Harness     h(HarnessConfig::seeded(args.seed));
  Apb&        apb = h.apb();
  for (int lane = 0; lane < kRxLanes; ++lane) h.channel().set_closed(lane, true);
  h.set_eye_mask(kAllLanes);
  h.reset();
  h.program_timing();
  h.disable_tracking();
  apb.wr(PK_REG_IRQ_ENABLE, PK_IRQ_DEAD_LANE | PK_IRQ_TRAIN_DONE);
  h.set_watchdog(600000);
  uint64_t start = h.now();
  apb.wr(PK_REG_CTRL, PK_CTRL_TRAIN_START);

  // Steps seen in STATUS, and the clock each one was first seen
  std::vector<std::pair<int, int64_t>> steps;
  bool                                 done = false;
  while (h.now() - start < 420000) {
    uint32_t status = apb.rd(PK_REG_STATUS);
    int      step   = static_cast<int>((status >> PK_STATUS_STEP_LSB) & 0xF);
    if ((status & PK_STATUS_TRAINING) && (steps.empty() || steps.back().first != step)) {
      steps.push_back({step, static_cast<int64_t>(h.now())});
    }
    if (h.init_complete()) {
      done = true;
      break;
    }
    h.run(20);
  }
  std::string line;
  for (const auto& step : steps) line += " " + std::to_string(step.first);
  h.note("%s: training took %llu clocks, steps%s", test,
         static_cast<unsigned long long>(h.now() - start), line.c_str());
  if (!h.check(done, "%s: training not complete within 420,000 clocks", test)) return h.errors();
  h.read_latency();

  // Every lane dead at the read gate step, as the step model gives it
  int retries = static_cast<int>((apb.rd(PK_REG_TRAIN_CFG) >> PK_TRAIN_RETRIES_LSB) & 0xF);
  std::vector<uint32_t> attempts(static_cast<size_t>(retries + 1), 0u);
  tlm::StepOutcome      outcome = tlm::step_outcome(attempts, kAllLanes, retries);
  uint32_t              dead    = apb.rd(PK_REG_LANE_DEAD);
  uint32_t              pass    = apb.rd(PK_REG_LANE_PASS);
  uint32_t              irq     = apb.rd(PK_REG_IRQ_STATUS);
  h.note("%s: LANE_DEAD 0x%05x, LANE_PASS 0x%05x, IRQ_STATUS 0x%03x", test, dead, pass, irq);
  h.check(dead == outcome.dead_mask && pass == outcome.pass_mask,
          "%s: LANE_DEAD 0x%05x LANE_PASS 0x%05x, model 0x%05x and 0x%05x", test, dead, pass,
          outcome.dead_mask, outcome.pass_mask);
  h.check((irq & PK_IRQ_DEAD_LANE) && (irq & PK_IRQ_TRAIN_DONE),
          "%s: IRQ_STATUS 0x%03x, expected DEAD_LANE and TRAIN_DONE", test, irq);
  h.check(h.irq(), "%s: irq low with DEAD_LANE and TRAIN_DONE enabled", test);
  int wrong = 0;
  for (int lane = 0; lane < kRxLanes; ++lane) {
    uint32_t stat = apb.lane_rd(lane, PK_LN_LANE_STAT);
    bool     ok   = (stat & PK_LN_STAT_DEAD) && !(stat & PK_LN_STAT_PASS) &&
              PK_LN_STAT_STEP(stat) == 3;
    if (!ok && wrong++ < 4) {
      h.fail("%s: lane %d LANE_STAT 0x%03x, expected dead at step 3", test, lane, stat);
    }
  }

  // Training bursts after the read gate step, printed only
  int64_t after = -1;
  for (const auto& step : steps) {
    if (step.first > 3 && after < 0) after = step.second;
  }
  if (after >= 0) {
    h.note("%s: %d RDTR and %d WRTR on the DRAM port after step 3 ended", test,
           h.dram().count_commands(kOpRdtr, after, static_cast<int64_t>(h.now())),
           h.dram().count_commands(kOpWrtr, after, static_cast<int64_t>(h.now())));
  }
  h.finish();
  return h.errors();
}

// ============================================================================
// eye_scan_ref_end
// ============================================================================
// tREFI 300 and tRFC 250, so a window that ends soon after one of the slice's
// REF must be held until tRFC has passed. Six scans aborted at spread-out
// clocks and one retrain.
int test_eye_scan_ref_end(const TestArgs& args) {
  const char*    test = "eye_scan_ref_end";
  Harness        h(HarnessConfig::seeded(args.seed));
  EyeWatch       watch(h);
  ControllerRefs refs(h);
  SliceTiming&   t = h.timing();
  t.trefi          = 300;
  t.trfc           = 250;
  h.reset();
  h.program_timing();
  h.disable_tracking();
  h.restore_analytic();
  Apb&      apb  = h.apb();
  const int lane = static_cast<int>((args.seed * 13 + 5) % kRxLanes);
  apb.wr(PK_REG_IRQ_ENABLE, PK_IRQ_EYE_DONE | PK_IRQ_TRAIN_DONE);

  int held = 0;
  for (int round = 0; round < 6; ++round) {
    Settings settings = read_settings(h);
    int64_t  due      = -1;
    AbortRun run      = abort_when(
        h, watch, eye_cfg(lane, round & 1, 1),
        [&] {
          if (due < 0) due = watch.windows.back().grant + 4000 + 53 * round;
          return static_cast<int64_t>(h.now()) >= due;
        },
        20000, test);
    if (!run.ended) break;
    char what[32];
    std::snprintf(what, sizeof what, "aborted scan %d", round);
    check_ref_end(h, refs, run.fall, test, what, held);
    check_settings_kept(h, settings, test, "after the aborted scan");
    h.run(500);
  }

  // A retrain ends the same way
  size_t from = watch.windows.size();
  apb.wr(PK_REG_IRQ_STATUS, 0xFFFFFFFFu);
  apb.wr(PK_REG_CTRL, PK_CTRL_TRAIN_START);
  h.set_watchdog(2500000);
  bool ended = h.run_until(
      [&] {
        int index = watch.find(kTypeRetrain, from);
        return index >= 0 && watch.windows[static_cast<size_t>(index)].done();
      },
      2000000);
  if (h.check(ended, "%s: retrain not requested and finished", test)) {
    size_t                  index  = static_cast<size_t>(watch.find(kTypeRetrain, from));
    const EyeWatch::Window& window = watch.windows[index];
    h.check(window.granted(), "%s: retrain request not granted", test);
    check_ref_end(h, refs, window.fall, test, "retrain", held);
    h.read_latency();
    h.check(apb.rd(PK_REG_IRQ_STATUS) & PK_IRQ_TRAIN_DONE, "%s: no TRAIN_DONE after the retrain",
            test);
  }
  h.note("%s: %d of 7 windows ended within 8 clocks of the tRFC bound", test, held);
  h.finish();
  return h.errors();
}

// ============================================================================
// Grants inside a tracker gap
// ============================================================================
// AFE codes of the live settings
AfeCodes live_codes(const Settings& s, uint32_t term) {
  AfeCodes codes;
  for (int lane = 0; lane < kRxLanes; ++lane) {
    codes.rx_pi[lane] = static_cast<uint8_t>(PK_LN_RX_PHASE(s.live_rx[lane]) & 63);
    codes.upper[lane] = static_cast<uint8_t>(PK_LN_RX_UPPER(s.live_rx[lane]));
    codes.lower[lane] = static_cast<uint8_t>(PK_LN_RX_LOWER(s.live_rx[lane]));
  }
  for (int lane = 0; lane < kTxLanes; ++lane) {
    codes.tx_pi[lane] = static_cast<uint8_t>(PK_LN_TX_PHASE(s.live_tx[lane]) & 63);
  }
  codes.term = term;
  return codes;
}

// With the request of window `index` high and denied, waits for the
// controller's next REF and grants 20 clocks into its gap. Returns the DFI
// clock of that REF.
int64_t grant_in_gap(Harness& h, EyeWatch& watch, size_t index, const char* test) {
  Controller&   ctrl  = h.ctrl();
  const int64_t delay = h.timing().dfi_to_dram();
  int64_t       rise  = watch.windows[index].rise;
  size_t        refs  = h.dram().refresh_clocks().size();
  bool          seen  = h.run_until(
      [&] {
        std::vector<int64_t> clocks = h.dram().refresh_clocks();
        return clocks.size() > refs && clocks.back() - delay > rise;
      },
      static_cast<uint64_t>(2 * h.timing().trefi));
  if (!h.check(seen && !watch.windows[index].done(),
               "%s: no controller REF while the request waited", test)) {
    return -1;
  }
  int64_t ref = h.dram().refresh_clocks().back() - delay;
  ctrl.config().grant       = Grant::Late;
  ctrl.config().grant_delay = static_cast<int>(ref + 20 - rise);
  bool granted = h.run_until([&] { return watch.windows[index].granted(); }, 100);
  h.note("%s: request %lld, controller REF %lld, grant %lld", test, static_cast<long long>(rise),
         static_cast<long long>(ref), static_cast<long long>(watch.windows[index].grant));
  h.check(granted && watch.windows[index].grant < ref + h.timing().trfc,
          "%s: request not granted inside the gap of the REF at %lld", test,
          static_cast<long long>(ref));
  ctrl.config().grant = Grant::Prompt;
  return ref;
}

void set_late_grants(Harness& h) {
  h.apb().wr(PK_REG_PHYUPD, PK_PHYUPD(3000, 64, 4));
  h.ctrl().config().resp_timeout = 3000;
  h.ctrl().config().grant        = Grant::Deny;
}

// ============================================================================
// retrain_in_gap
// ============================================================================
// Trained with the tracker on. A retrain request is held until the
// controller's next REF and granted inside that gap.
int test_retrain_in_gap(const TestArgs& args) {
  const char*    test = "retrain_in_gap";
  Harness        h(HarnessConfig::seeded(args.seed));
  EyeWatch       watch(h);
  ControllerRefs refs(h);
  Apb&           apb = h.apb();
  h.reset();
  h.program_timing();
  if (!h.train(test, 600000, 420000)) return h.errors();
  h.check(apb.rd(PK_REG_TRACK) & 1u, "%s: TRACK.ENABLE clear after training", test);
  apb.wr(PK_REG_IRQ_ENABLE, PK_IRQ_TRAIN_DONE | PK_IRQ_PROTO);
  h.run(3000);
  apb.wr(PK_REG_PROTO, 0xFFFFFFFFu);
  apb.wr(PK_REG_IRQ_STATUS, 0xFFFFFFFFu);
  set_late_grants(h);

  size_t from = watch.windows.size();
  apb.wr(PK_REG_CTRL, PK_CTRL_TRAIN_START);
  bool requested = h.run_until([&] { return watch.find(kTypeRetrain, from) >= 0; }, 5000);
  if (!h.check(requested, "%s: no retrain request", test)) return h.errors();
  size_t index = static_cast<size_t>(watch.find(kTypeRetrain, from));
  if (grant_in_gap(h, watch, index, test) < 0) return h.errors();
  h.set_watchdog(600000);
  bool ended = h.run_until([&] { return watch.windows[index].done(); }, 420000);
  if (!h.check(ended, "%s: retrain not finished", test)) return h.errors();
  int held = 0;
  check_ref_end(h, refs, watch.windows[index].fall, test, "retrain", held);
  h.read_latency();
  h.run(20);

  uint32_t irq   = apb.rd(PK_REG_IRQ_STATUS);
  uint32_t proto = apb.rd(PK_REG_PROTO);
  uint32_t state = (apb.rd(PK_REG_STATUS) >> PK_STATUS_RETRAIN_LSB) & 3u;
  uint32_t pass  = apb.rd(PK_REG_LANE_PASS);
  h.note("%s: retrain %lld..%lld, IRQ_STATUS 0x%03x, PROTO 0x%x, RETRAIN state %u, LANE_PASS "
         "0x%05x",
         test, static_cast<long long>(watch.windows[index].rise),
         static_cast<long long>(watch.windows[index].fall), irq, proto, state, pass);
  h.check(irq & PK_IRQ_TRAIN_DONE, "%s: no TRAIN_DONE after the retrain", test);
  h.check(proto == 0 && !(irq & PK_IRQ_PROTO), "%s: PROTO 0x%x, the REF kept the rules", test,
          proto);
  h.check(state == 0, "%s: STATUS.RETRAIN %u after the retrain", test, state);
  h.check(pass == kAllLanes, "%s: LANE_PASS 0x%05x after the retrain", test, pass);
  check_target(h, pass, test, "retrained settings");
  h.finish();
  return h.errors();
}

// ============================================================================
// eye_scan_in_gap
// ============================================================================
// As retrain_in_gap with an eye-scan request. The scan starts only once the
// tracker has finished with the gap, so every RDTR of the scan comes after
// the gap. The tracker is switched off once the scan has its grant, so that
// the codes after the scan can be compared with the live settings.
int test_eye_scan_in_gap(const TestArgs& args) {
  const char*    test = "eye_scan_in_gap";
  Harness        h(HarnessConfig::seeded(args.seed));
  EyeWatch       watch(h);
  ControllerRefs refs(h);
  Apb&           apb  = h.apb();
  const int      lane = static_cast<int>((args.seed * 3 + 9) % kRxLanes);
  h.reset();
  h.program_timing();
  if (!h.train(test, 600000, 420000)) return h.errors();
  h.check(apb.rd(PK_REG_TRACK) & 1u, "%s: TRACK.ENABLE clear after training", test);
  apb.wr(PK_REG_IRQ_ENABLE, PK_IRQ_EYE_DONE | PK_IRQ_PROTO);
  h.run(3000);
  apb.wr(PK_REG_PROTO, 0xFFFFFFFFu);
  set_late_grants(h);

  Settings settings = read_settings(h);
  AfeCodes live     = live_codes(settings, h.codes().term);
  apb.wr(PK_REG_EYE_CFG, eye_cfg(lane, false, 1));
  apb.wr(PK_REG_IRQ_STATUS, 0xFFFFFFFFu);
  size_t from = watch.windows.size();
  apb.wr(PK_REG_CTRL, PK_CTRL_EYE_START);
  bool requested = h.run_until([&] { return watch.find(kTypeEye, from) >= 0; }, 5000);
  if (!h.check(requested, "%s: no eye-scan request", test)) return h.errors();
  size_t index = static_cast<size_t>(watch.find(kTypeEye, from));
  watch.arm(lane, false, live);

  // Other lanes may be off their live codes until the tracker is done with
  // the gap, the last clock of which is recorded
  auto at_live = [&] {
    const AfeCodes& codes = h.codes();
    for (int other = 0; other < kRxLanes; ++other) {
      if (other != lane && !codes.rx_equal(live, other)) return false;
    }
    for (int other = 0; other < kTxLanes; ++other) {
      if (!codes.tx_equal(live, other)) return false;
    }
    return codes.lower[lane] == live.lower[lane];
  };
  bool    following = false;
  int64_t last_off  = -1;
  h.add_monitor([&] {
    if (following && !at_live()) last_off = static_cast<int64_t>(h.now());
  });
  int64_t ref = grant_in_gap(h, watch, index, test);
  if (ref < 0) return h.errors();
  following = true;
  h.disable_tracking();

  int64_t grant   = watch.windows[index].grant;
  int64_t gap_end = ref + h.timing().trfc;
  bool    settled = h.run_until(
      [&] { return static_cast<int64_t>(h.now()) > gap_end && at_live(); }, 2000);
  following = false;
  h.note("%s: other lanes off their live codes in %llu clocks from the grant, first %lld, last "
         "%lld",
         test, static_cast<unsigned long long>(watch.foreign_changes),
         static_cast<long long>(watch.first_foreign), static_cast<long long>(last_off));
  if (!h.check(settled, "%s: other lanes not back at their live codes 2,000 clocks after the "
                        "grant", test)) {
    return h.errors();
  }

  ScanRequest request;
  request.lane         = lane;
  request.bursts       = 1;
  request.start        = false;
  request.first_window = index;
  request.live         = &live;
  request.check_result = false;
  ScanOutcome outcome  = run_scan(h, watch, request, test);
  if (!outcome.ended) return h.errors();
  int64_t done = std::max(last_off, grant);
  int     scan = rdtr_between(h, done, watch.windows[index].fall + h.timing().dfi_to_dram());
  h.note("%s: %d RDTR from the grant at %lld to the fall, %d of them after the tracker was done "
         "at %lld",
         test, outcome.rdtr, static_cast<long long>(grant), scan, static_cast<long long>(done));
  h.check(scan == kPoints * request.bursts,
          "%s: %d RDTR after the tracker was done, expected the whole scan of %d, so the scan "
          "started while the tracker held the gap",
          test, scan, kPoints * request.bursts);
  h.check(PK_EYE_RESULT(outcome.eye_status) == PK_EYE_RESULT_COMPLETE &&
              PK_EYE_LANE(outcome.eye_status) == static_cast<uint32_t>(lane),
          "%s: EYE_STATUS 0x%x, expected complete on lane %d", test, outcome.eye_status, lane);
  h.check(outcome.rdtr >= kPoints, "%s: %d RDTR in the window, fewer than the %d points", test,
          outcome.rdtr, kPoints);
  int held = 0;
  check_ref_end(h, refs, watch.windows[index].fall, test, "eye scan", held);
  uint32_t proto = apb.rd(PK_REG_PROTO);
  h.check(proto == 0 && !(outcome.irq_status & PK_IRQ_PROTO),
          "%s: PROTO 0x%x, the REF kept the rules", test, proto);
  check_scan(h, read_ram(h), model_scan(h, lane, false, 1, settings.live_rx[lane]), test);
  h.finish();
  return h.errors();
}

// ============================================================================
// cmd_in_init_step
// ============================================================================
// The controller writes the aggressor seed register in each of the 64 clocks
// after TRAIN_START, while the slice writes the mode registers of its first
// step. Each MRW is passed through and flagged, and training completes with
// the latencies at the DRAM as programmed.
int test_cmd_in_init_step(const TestArgs& args) {
  const char* test = "cmd_in_init_step";
  Harness     h(HarnessConfig::seeded(args.seed));
  Apb&        apb  = h.apb();
  Controller& ctrl = h.ctrl();
  h.reset();
  h.program_timing();
  h.disable_tracking();
  apb.wr(PK_REG_IRQ_ENABLE, PK_IRQ_PROTO | PK_IRQ_TRAIN_DONE);

  const uint32_t kSeed  = (static_cast<uint32_t>(kMrAggSeed) << 16) | 0x5A5Au;
  const int      kFlood = 64;
  size_t         mark   = h.dram().commands().size();
  uint64_t       start  = h.now();
  auto           flood  = [&] {
    for (int i = 0; i < kFlood; ++i) {
      ctrl.raw_command(kOpMrw, kSeed);
      h.tick();
    }
    h.run(static_cast<uint64_t>(h.timing().dfi_to_dram()) + 2);

    // The flood and the slice's own mode-register writes on the DRAM port
    int                  passed = 0;
    std::vector<int64_t> slice_mrw;
    for (size_t i = mark; i < h.dram().commands().size(); ++i) {
      const DramCommand& command = h.dram().commands()[i];
      if (command.op != kOpMrw) continue;
      if (command.addr == kSeed) ++passed;
      else slice_mrw.push_back(command.clock);
    }
    int64_t first = passed > 0 ? static_cast<int64_t>(start) + h.timing().dfi_to_dram() : -1;
    std::string line;
    for (int64_t clock : slice_mrw) line += " " + std::to_string(clock);
    h.note("%s: %d of %d controller MRW on the DRAM port from about %lld, slice MRW at%s", test,
           passed, kFlood, static_cast<long long>(first), line.c_str());
    h.check(passed == kFlood, "%s: %d of %d controller MRW passed to the DRAM", test, passed,
            kFlood);
  };

  uint64_t clocks = 0;
  bool     done   = h.train(test, 600000, 420000, &clocks, flood);
  h.note("%s: training took %llu clocks", test, static_cast<unsigned long long>(clocks));
  if (!done) return h.errors();
  uint32_t proto = apb.rd(PK_REG_PROTO);
  uint32_t irq   = apb.rd(PK_REG_IRQ_STATUS);
  h.note("%s: PROTO 0x%x, IRQ_STATUS 0x%03x, DRAM RL %d WL %d WCRCL %d", test, proto, irq,
         h.dram().rl(), h.dram().wl(), h.dram().wcrcl());
  h.check(proto & PK_PROTO_CMD_OWNED, "%s: PROTO 0x%x, bit 0 not set by the MRW flood", test,
          proto);
  h.check((irq & PK_IRQ_PROTO) && (irq & PK_IRQ_TRAIN_DONE),
          "%s: IRQ_STATUS 0x%03x, expected PROTO and TRAIN_DONE", test, irq);
  const SliceTiming& t = h.timing();
  h.check(h.dram().rl() == t.rl && h.dram().wl() == t.wl && h.dram().wcrcl() == t.wcrcl,
          "%s: DRAM RL %d WL %d WCRCL %d, programmed %d %d %d", test, h.dram().rl(),
          h.dram().wl(), h.dram().wcrcl(), t.rl, t.wl, t.wcrcl);
  uint32_t pass = apb.rd(PK_REG_LANE_PASS);
  h.check(pass == kAllLanes, "%s: LANE_PASS 0x%05x after training", test, pass);
  check_target(h, pass, test, "trained settings");
  h.finish();
  return h.errors();
}

// ============================================================================
// restore_refresh
// ============================================================================
// tREFI 2 and tRFC 1, then the restore sequence, whose DRAM initialization
// step writes the mode registers between the slice's own REF.
int test_restore_refresh(const TestArgs& args) {
  const char*  test = "restore_refresh";
  Harness      h(HarnessConfig::seeded(args.seed));
  SliceTiming& t = h.timing();
  t.trefi        = 2;
  t.trfc         = 1;
  h.reset();
  h.program_timing();
  h.disable_tracking();
  int64_t start = static_cast<int64_t>(h.now());
  h.restore_analytic();
  int64_t end = static_cast<int64_t>(h.now());

  // REF spacing while the slice owned the bus, and the mode registers
  std::vector<int64_t> refs;
  for (int64_t clock : h.dram().refresh_clocks()) {
    if (clock >= start && clock <= end) refs.push_back(clock);
  }
  int64_t worst = 0;
  for (size_t i = 1; i < refs.size(); ++i) worst = std::max(worst, refs[i] - refs[i - 1]);
  h.note("%s: restore from %lld to %lld, %zu REF, largest interval %lld, DRAM RL %d WL %d WCRCL "
         "%d",
         test, static_cast<long long>(start), static_cast<long long>(end), refs.size(),
         static_cast<long long>(worst), h.dram().rl(), h.dram().wl(), h.dram().wcrcl());
  h.check(refs.size() >= 2 && worst <= t.trefi, "%s: %zu REF, largest interval %lld, tREFI %d",
          test, refs.size(), static_cast<long long>(worst), t.trefi);
  h.check(h.dram().rl() == t.rl && h.dram().wl() == t.wl && h.dram().wcrcl() == t.wcrcl,
          "%s: DRAM RL %d WL %d WCRCL %d, programmed %d %d %d", test, h.dram().rl(),
          h.dram().wl(), h.dram().wcrcl(), t.rl, t.wl, t.wcrcl);

  // Live, shadow and previous hold the restore values
  Settings settings = read_settings(h);
  int      wrong    = 0;
  for (int lane = 0; lane < kRxLanes; ++lane) {
    const LaneRestore& value = h.restored()[lane];
    uint32_t           rx    = PK_LN_RX(value.read_phase, value.upper, value.lower);
    bool ok = settings.live_rx[lane] == rx && settings.shadow_rx[lane] == rx &&
              settings.prev_rx[lane] == rx;
    if (lane < kTxLanes) {
      uint32_t tx = static_cast<uint32_t>(value.write_phase);
      ok = ok && PK_LN_TX_PHASE(settings.live_tx[lane]) == tx &&
           PK_LN_TX_PHASE(settings.shadow_tx[lane]) == tx &&
           PK_LN_TX_PHASE(settings.prev_tx[lane]) == tx;
    }
    if (!ok && wrong++ < 4) {
      h.fail("%s: lane %d live/shadow/previous rx 0x%08x/0x%08x/0x%08x, restored 0x%08x", test,
             lane, settings.live_rx[lane], settings.shadow_rx[lane], settings.prev_rx[lane], rx);
    }
  }
  h.finish();
  return h.errors();
}

// ============================================================================
// cmd_in_tracker_gap
// ============================================================================
// Trained with the tracker on and traffic running. While the tracker probes
// in the gap of a controller REF, the controller writes the aggressor seed
// register. The gap is given up with the settings unchanged, and later gaps
// are probed as before.
int test_cmd_in_tracker_gap(const TestArgs& args) {
  const char*    test = "cmd_in_tracker_gap";
  Harness        h(HarnessConfig::seeded(args.seed));
  ControllerRefs refs(h);
  Apb&           apb  = h.apb();
  Controller&    ctrl = h.ctrl();
  h.reset();
  h.program_timing();
  if (!h.train(test, 600000, 420000)) return h.errors();
  apb.wr(PK_REG_IRQ_ENABLE, kIrqAll);
  ctrl.config().traffic = true;
  h.run(5000);
  apb.wr(PK_REG_PROTO, 0xFFFFFFFFu);
  apb.wr(PK_REG_IRQ_STATUS, 0xFFFFFFFFu);

  // A probe in progress: some lane off its live code inside a gap
  Settings     settings = read_settings(h);
  AfeCodes     live     = live_codes(settings, h.codes().term);
  const int    trfc     = h.timing().trfc;
  const int64_t delay   = h.timing().dfi_to_dram();
  auto         gap_open = [&] {
    std::vector<int64_t> clocks = h.dram().refresh_clocks();
    return !clocks.empty() && static_cast<int64_t>(h.now()) < clocks.back() - delay + trfc;
  };
  auto probing = [&] { return gap_open() && !(h.codes() == live); };
  h.set_watchdog(400000);
  bool found = h.run_until(probing, 20000);
  if (!h.check(found, "%s: no tracker probe seen in the gaps of 20,000 clocks", test)) {
    return h.errors();
  }
  int64_t  ref    = h.dram().refresh_clocks().back() - delay;
  int64_t  probe  = static_cast<int64_t>(h.now());
  uint32_t kSeed  = (static_cast<uint32_t>(kMrAggSeed) << 16) | 0x3C3Cu;
  size_t   before = static_cast<size_t>(h.dram().count_commands(kOpMrw, 0, INT64_MAX));
  ctrl.raw_command(kOpMrw, kSeed);
  h.tick();
  int64_t issued = static_cast<int64_t>(h.now()) - 1;

  // The rest of the gap, then the settings
  h.run_until([&] { return !gap_open(); }, static_cast<uint64_t>(trfc + 10));
  h.run(20);
  size_t   after  = static_cast<size_t>(h.dram().count_commands(kOpMrw, 0, INT64_MAX));
  uint32_t proto  = apb.rd(PK_REG_PROTO);
  uint32_t irq    = apb.rd(PK_REG_IRQ_STATUS);
  h.note("%s: controller REF at %lld, probe seen at %lld, MRW driven at %lld, PROTO 0x%x, "
         "IRQ_STATUS 0x%03x",
         test, static_cast<long long>(ref), static_cast<long long>(probe),
         static_cast<long long>(issued), proto, irq);
  h.check(after == before + 1, "%s: %zu MRW on the DRAM port after the one driven, expected 1",
          test, after - before);
  h.check((proto & PK_PROTO_CMD_OWNED) && (irq & PK_IRQ_PROTO),
          "%s: PROTO 0x%x, IRQ_STATUS 0x%03x, expected bit 0 and the PROTO interrupt", test, proto,
          irq);
  h.check(h.codes() == live, "%s: AFE codes off the live settings after the gap", test);
  check_settings_kept(h, settings, test, "after the abandoned gap");

  // Later gaps are probed again, and tracking raises no alarm
  apb.wr(PK_REG_PROTO, 0xFFFFFFFFu);
  apb.wr(PK_REG_IRQ_STATUS, 0xFFFFFFFFu);
  uint64_t checked = ctrl.reads_checked();
  live             = live_codes(read_settings(h), h.codes().term);
  bool again       = h.run_until(probing, 20000);
  h.check(again, "%s: no tracker probe in the gaps of the 20,000 clocks after", test);
  h.run(20000);
  ctrl.config().traffic = false;
  h.check(ctrl.drain(), "%s: controller reads not all returned", test);
  irq   = apb.rd(PK_REG_IRQ_STATUS);
  proto = apb.rd(PK_REG_PROTO);
  h.note("%s: %llu reads checked after the gap, IRQ_STATUS 0x%03x, PROTO 0x%x", test,
         static_cast<unsigned long long>(ctrl.reads_checked() - checked), irq, proto);
  h.check(!(irq & PK_IRQ_ALARM) && proto == 0,
          "%s: IRQ_STATUS 0x%03x PROTO 0x%x in the run after the gap", test, irq, proto);
  h.check(ctrl.reads_checked() - checked > 1000, "%s: only %llu reads checked after the gap",
          test, static_cast<unsigned long long>(ctrl.reads_checked() - checked));
  h.finish();
  return h.errors();
}

// ============================================================================
// eye_scan_abort_wait
// ============================================================================
// SETTLE 15 at CMD_DELAY 1 and RL 4 after a restore, so the scanner waits
// after every probe change, and at BURSTS 15 the first results of a point
// return while its last RDTR are still issued. EYE_ABORT in the wait after a
// probe change at BURSTS 0, then in the wait for the results of a point's
// last RDTR at BURSTS 15.
int test_eye_scan_abort_wait(const TestArgs& args) {
  const char*  test = "eye_scan_abort_wait";
  Harness      h(HarnessConfig::seeded(args.seed));
  EyeWatch     watch(h);
  SliceTiming& t = h.timing();
  t.cmd_delay    = 1;
  t.rl           = 4;
  t.wl           = 4;
  t.settle       = 15;
  h.reset();
  h.program_timing();
  h.disable_tracking();
  h.restore_analytic();
  Apb&      apb  = h.apb();
  const int lane = static_cast<int>((args.seed * 7 + 3) % kRxLanes);
  apb.wr(PK_REG_IRQ_ENABLE, PK_IRQ_EYE_DONE | PK_IRQ_PROTO);
  apb.wr(PK_REG_PROTO, 0xFFFFFFFFu);

  // Abort between a probe change and the point's RDTR, BURSTS 0 read as 1
  {
    Settings  settings = read_settings(h);
    AfeCodes  codes    = h.codes();
    EyeMap    old_map  = read_ram(h);
    ScanModel model    = model_scan(h, lane, false, 0, settings.live_rx[lane]);
    watch.arm(lane, false, codes);
    const int                  points = 60 + static_cast<int>(args.seed % 7) * 9;
    std::unique_ptr<RdtrCount> counter;
    int64_t                    change = -1;
    int                        before = 0;
    AfeCodes                   last   = codes;
    AbortRun                   run    = abort_when(
        h, watch, eye_cfg(lane, false, 0),
        [&] {
          if (!counter) counter.reset(new RdtrCount(h, watch.windows.back().grant));
          int  seen  = counter->count();
          bool moved = !h.codes().rx_equal(last, lane);
          last       = h.codes();
          if (seen < points || !moved) return false;
          change = static_cast<int64_t>(h.now());
          before = seen;
          return true;
        },
        scan_limit(h, 0), test);
    if (!run.ended) return h.errors();
    int after = rdtr_between(h, change, run.fall + h.timing().dfi_to_dram());
    h.note("%s: settle wait: probe change at %lld after %d RDTR, EYE_ABORT at %lld, %d RDTR "
           "after the change, %d in the window",
           test, static_cast<long long>(change), before, static_cast<long long>(run.abort_clock),
           after, run.rdtr);
    h.check(after == 0, "%s: settle wait: %d RDTR after the probe change that EYE_ABORT followed",
            test, after);

    // A point probed by one burst counts at most its 40 symbols
    EyeMap map  = read_ram(h);
    int    over = 0;
    for (int index = 0; index < kPoints; ++index) {
      size_t at = static_cast<size_t>(index);
      if (map[at] != old_map[at] && map[at] > 40) ++over;
    }
    h.check(over == 0, "%s: settle wait: %d stored points count more than the 40 symbols of one "
                       "burst at BURSTS 0",
            test, over);
    check_stored(h, old_map, map, model, before, test);
    h.check(h.codes() == codes, "%s: settle wait: AFE codes after the abort differ from before",
            test);
    h.check(watch.foreign_changes == 0,
            "%s: settle wait: the scan moved another lane or the other slicer", test);
    check_settings_kept(h, settings, test, "after the abort in the settle wait");
    h.run(2000);
  }

  // Abort once the last RDTR of a point is on the DRAM port
  {
    const int bursts   = 15;
    Settings  settings = read_settings(h);
    AfeCodes  codes    = h.codes();
    EyeMap    old_map  = read_ram(h);
    ScanModel model    = model_scan(h, lane, true, bursts, settings.live_rx[lane]);
    watch.arm(lane, true, codes);
    const int                  target = bursts * (20 + static_cast<int>(args.seed % 5) * 7);
    std::unique_ptr<RdtrCount> counter;
    AbortRun                   run = abort_when(
        h, watch, eye_cfg(lane, true, bursts),
        [&] {
          if (!counter) counter.reset(new RdtrCount(h, watch.windows.back().grant));
          return counter->count() >= target;
        },
        scan_limit(h, bursts), test);
    if (!run.ended) return h.errors();
    int late = rdtr_between(h, run.abort_clock + h.timing().cmd_delay + 1,
                            run.fall + h.timing().dfi_to_dram());
    h.note("%s: result wait: EYE_ABORT at %lld after RDTR %d, %d RDTR in the window, %d after "
           "the abort",
           test, static_cast<long long>(run.abort_clock), target, run.rdtr, late);
    h.check(late == 0, "%s: result wait: %d RDTR on the DRAM port after the EYE_ABORT access",
            test, late);
    check_stored(h, old_map, read_ram(h), model, run.rdtr / bursts, test);
    h.check(h.codes() == codes, "%s: result wait: AFE codes after the abort differ from before",
            test);
    h.check(watch.foreign_changes == 0,
            "%s: result wait: the scan moved another lane or the other slicer", test);
    check_settings_kept(h, settings, test, "after the abort in the result wait");
  }
  uint32_t proto = apb.rd(PK_REG_PROTO);
  h.check(proto == 0, "%s: PROTO 0x%x after the aborted scans", test, proto);
  h.finish();
  return h.errors();
}

// ============================================================================
// eye_scan_restart
// ============================================================================
// A controller RD about 100 points into a granted scan at BURSTS 1 breaks the
// bus rules. The scan starts again from its first point once every lane has
// been idle for 32 clocks after the RD, and EYE_ABORT ends it 60 RDTR later.
int test_eye_scan_restart(const TestArgs& args) {
  const char* test = "eye_scan_restart";
  Harness     h(HarnessConfig::seeded(args.seed));
  EyeWatch    watch(h);
  Apb&        apb  = h.apb();
  Controller& ctrl = h.ctrl();
  h.reset();
  h.program_timing();
  h.disable_tracking();
  h.restore_analytic();
  const int  lane  = static_cast<int>((args.seed * 11 + 2) % kRxLanes);
  const bool lower = (args.seed & 1) == 0;
  apb.wr(PK_REG_IRQ_ENABLE, PK_IRQ_EYE_DONE | PK_IRQ_PROTO);

  // Data for the RD, written before the scan
  const uint32_t kAddress = 0x30000u;
  ctrl.write(kAddress, ctrl.random_burst());
  h.check(ctrl.drain(), "%s: write before the scan not drained", test);
  h.run(200);
  apb.wr(PK_REG_PROTO, 0xFFFFFFFFu);

  Settings  settings = read_settings(h);
  AfeCodes  codes    = h.codes();
  EyeMap    old_map  = read_ram(h);
  ScanModel model    = model_scan(h, lane, lower, 1, settings.live_rx[lane]);
  watch.arm(lane, lower, codes);

  // First point: phase index 0 saturated at read phase 0, code 0
  const int live     = static_cast<int>(PK_LN_RX_PHASE(settings.live_rx[lane]));
  const int first_pi = std::max(0, live - 32) & 63;

  // Scanned lane's PI code and slicer code as each RDTR reaches the DRAM port
  struct Probe {
    int64_t clock;
    int     pi;
    int     code;
  };
  std::vector<Probe> probes;
  size_t             logged = h.dram().commands().size();
  h.add_monitor([&] {
    const std::vector<DramCommand>& log = h.dram().commands();
    for (; logged < log.size(); ++logged) {
      if (log[logged].op != kOpRdtr) continue;
      const AfeCodes& now = h.codes();
      probes.push_back(
          {log[logged].clock, now.rx_pi[lane], lower ? now.lower[lane] : now.upper[lane]});
    }
  });

  // The RD once the scan is past its first points, the abort 60 RDTR after
  // it. The controller's refresh is held meanwhile, so that the RD is its
  // only command in the window.
  const int                  points = 100 + static_cast<int>(args.seed % 5) * 13;
  const int                  again  = 60;
  CtrlConfig&                config = ctrl.config();
  std::unique_ptr<RdtrCount> counter;
  int64_t                    driven = -1;
  int                        rd     = -1;
  AbortRun                   run    = abort_when(
      h, watch, eye_cfg(lane, lower, 1),
      [&] {
        if (!counter) counter.reset(new RdtrCount(h, watch.windows.back().grant));
        if (driven < 0) {
          if (counter->count() < points) return false;
          config.refresh    = false;
          config.ignore_ack = true;
          ctrl.read(kAddress);
          driven = static_cast<int64_t>(h.now());
          return false;
        }
        if (rd < 0) {
          rd = find_command(h, kOpRd, driven, static_cast<int64_t>(h.now()));
          if (rd >= 0) {
            config.ignore_ack = false;
            config.refresh    = true;
          }
          return false;
        }
        int64_t at    = h.dram().commands()[static_cast<size_t>(rd)].clock;
        int     later = 0;
        for (const Probe& probe : probes) later += probe.clock > at;
        return later >= again;
      },
      scan_limit(h, 1), test);
  if (!run.ended) return h.errors();
  if (!h.check(rd >= 0, "%s: controller RD not seen on the DRAM port", test)) return h.errors();

  // The RD on the DRAM port, the last busy clock of its lanes and the restart
  const SliceTiming& t       = h.timing();
  int64_t            rd_at   = h.dram().commands()[static_cast<size_t>(rd)].clock;
  int64_t            busy    = rd_at + std::max(h.restored_gate(), t.rl + 1);
  int64_t            end     = run.fall + t.dfi_to_dram();
  int                rd_seen = h.dram().count_commands(kOpRd, run.grant, end);
  const Probe*       last    = nullptr;
  const Probe*       next    = nullptr;
  int                before  = 0;
  for (const Probe& probe : probes) {
    if (probe.clock <= run.grant) continue;
    if (probe.clock < rd_at) {
      last = &probe;
      ++before;
    } else if (!next) {
      next = &probe;
    }
  }
  if (!h.check(last && next, "%s: no RDTR on one side of the controller RD", test)) {
    return h.errors();
  }
  int64_t issued = next->clock - t.cmd_delay;
  h.note("%s: RD driven at %lld, on the DRAM port at %lld, lanes busy to %lld, %d RDTR before "
         "it, the last at PI %d code %d, the next at %lld (issued %lld) at PI %d code %d",
         test, static_cast<long long>(driven), static_cast<long long>(rd_at),
         static_cast<long long>(busy), before, last->pi, last->code,
         static_cast<long long>(next->clock), static_cast<long long>(issued), next->pi,
         next->code);
  h.check(rd_seen == 1, "%s: %d RD on the DRAM port in the window, expected 1", test, rd_seen);
  h.check(last->pi != first_pi || last->code != 0,
          "%s: the RDTR before the RD was at the first point, so a restart cannot be seen", test);
  h.check(next->pi == first_pi && next->code == 0,
          "%s: first RDTR after the RD at PI %d code %d, the first point is PI %d code 0", test,
          next->pi, next->code, first_pi);
  h.check(issued > busy + 32,
          "%s: first RDTR after the RD issued %lld clocks after the RD's last busy clock %lld, "
          "the lanes must first be idle for 32 clocks",
          test, static_cast<long long>(issued - busy), static_cast<long long>(busy));

  // Flagged, then aborted as any running scan
  uint32_t proto = apb.rd(PK_REG_PROTO);
  h.note("%s: PROTO 0x%x, IRQ_STATUS 0x%03x, EYE_STATUS 0x%x", test, proto, run.irq_status,
         run.eye_status);
  h.check(proto == PK_PROTO_CMD_OWNED, "%s: PROTO 0x%x, expected bit 0 alone for the RD", test,
          proto);
  h.check(run.irq_status & PK_IRQ_PROTO, "%s: IRQ_STATUS 0x%03x without PROTO", test,
          run.irq_status);
  h.check(PK_EYE_LANE(run.eye_status) == static_cast<uint32_t>(lane) &&
              ((run.eye_status & PK_EYE_LOWER) != 0) == lower,
          "%s: EYE_STATUS 0x%x, lane %d %s eye requested", test, run.eye_status, lane,
          lower ? "lower" : "upper");

  // Both passes store a prefix of the same point order
  int after = 0;
  for (const Probe& probe : probes) after += probe.clock >= rd_at && probe.clock <= end;
  check_stored(h, old_map, read_ram(h), model, std::max(before, after), test);
  h.check(h.codes() == codes, "%s: AFE codes after the abort differ from before", test);
  h.check(watch.foreign_changes == 0, "%s: the scan moved another lane or the other slicer", test);
  check_settings_kept(h, settings, test, "after the restarted scan");
  h.check(ctrl.drain(), "%s: controller RD not returned", test);
  h.finish();
  return h.errors();
}

}  // namespace

const std::vector<TestInfo>& cov_tests() {
  static const std::vector<TestInfo> list = {
      {"eye_scan_command", test_eye_scan_command, true},
      {"eye_scan_late_dead", test_eye_scan_late_dead, false},
      {"update_deadline_write", test_update_deadline_write, true},
      {"eye_scan_abort_point", test_eye_scan_abort_point, false},
      {"eye_scan_settle", test_eye_scan_settle, false},
      {"eye_scan_low_phase", test_eye_scan_low_phase, false},
      {"eye_scan_refresh", test_eye_scan_refresh, false},
      {"train_all_dead", test_train_all_dead, false},
      {"eye_scan_ref_end", test_eye_scan_ref_end, false},
      {"retrain_in_gap", test_retrain_in_gap, false},
      {"eye_scan_in_gap", test_eye_scan_in_gap, false},
      {"cmd_in_init_step", test_cmd_in_init_step, true},
      {"restore_refresh", test_restore_refresh, false},
      {"cmd_in_tracker_gap", test_cmd_in_tracker_gap, true},
      {"eye_scan_abort_wait", test_eye_scan_abort_wait, false},
      {"eye_scan_restart", test_eye_scan_restart, true},
  };
  return list;
}

}  // namespace pk

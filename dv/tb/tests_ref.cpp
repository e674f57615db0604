// ============================================================================
// tests_ref.cpp : slice refresh and bus hand-back tests
// ============================================================================
#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <string>
#include <vector>

#include "Vpk_slice.h"
#include "ctrl.h"
#include "harness.h"
#include "pk_regs.h"
#include "tests.h"

namespace pk {

const std::vector<TestInfo>& ref_tests();

namespace {

// ============================================================================
// REF checker
// ============================================================================
// Watches every REF on the DRAM command port and the DFI handshake ports.
// A REF is the controller's when a REF was on the DFI CMD_DELAY + 1 clocks
// earlier, and the slice's otherwise, issued CMD_DELAY clocks earlier. The
// spacing of two REFs is checked against max(tREFI, tRFC) when the slice
// owned the bus for training, a restore, a retrain or a scan between them,
// and against the hand-back bound when the second is the first REF after a
// hand-back. Both are also checked in every clock while no REF has come.
class RefChecker {
 public:
  enum Owner { kController, kInit, kWindow, kTracking };

  struct Handback {
    const char* what;
    int64_t     clock;      // first clock with the bus returned
    int         margin;     // clocks the next REF must be due after it
    int64_t     slice_ref;  // issue clock of the slice's last REF before it, or -1
    int64_t     last_ref;   // DRAM clock of the last REF issued before it
    int64_t     next_ref;   // DRAM clock of the first REF issued from it on
    int64_t     due;        // issue clock at which the next REF was due
    int         bound;
  };

  // REFs on both sides of a retrain or scan grant
  struct GrantGap {
    int64_t grant;
    int64_t before;
    int64_t after;
  };

  explicit RefChecker(Harness& harness) : h_(harness) {
    h_.add_monitor([this] { step(); });
  }

  void set_ack_latency(int clocks) { ack_latency_ = std::max(1, clocks); }

  int own_bound() const {
    const SliceTiming& t = h_.timing();
    return std::max(t.trefi, t.trfc);
  }
  int handback_bound(int margin) const {
    const SliceTiming& t = h_.timing();
    return t.trefi >= t.trfc + margin ? t.trefi : t.trfc + margin;
  }

  // Results
  int64_t               refs        = 0;
  int64_t               slice_refs  = 0;
  int64_t               ctrl_refs   = 0;
  int64_t               worst_owned = 0;   // spacing while the slice owns the bus
  int64_t               first_gap   = -1;  // first DRAM command to the first REF
  int                   tracking    = 0;   // tracking windows granted
  std::vector<Handback> handbacks;
  std::vector<GrantGap> grants;

 private:
  struct Period {
    Owner   owner;
    int64_t start;
    int64_t end;  // last clock, -1 while open
  };

  void step() {
    const int64_t t = static_cast<int64_t>(h_.now());
    if (h_.in_reset()) {
      clear();
      return;
    }
    Vpk_slice&         top    = h_.dut();
    const SliceTiming& timing = h_.timing();

    // DFI REF of this clock
    if (top.dfi_cmd_valid && top.dfi_cmd_op == kOpRef) dfi_refs_.push_back(t);
    while (!dfi_refs_.empty() && dfi_refs_.front() < t - 64) dfi_refs_.pop_front();

    // Ownership of this clock
    const bool init = h_.init_complete();
    const bool req  = h_.phyupd_req();
    const bool ack  = top.dfi_phyupd_ack;
    if (init && !init_q_) handback("dfi_init_complete rise", t, 4);
    if (req && ack && !granted_) {
      granted_ = true;
      grant_   = t;
      type_    = h_.phyupd_type();
      if (type_ == 0) ++tracking;
      else grants.push_back({t, -1, -1});
    }
    if (granted_ && !req && req_q_ && type_ != 0) handback("request fall", t, ack_latency_ + 4);
    if (granted_ && !req && !ack) granted_ = false;
    init_q_ = init;
    req_q_  = req;

    Owner owner = kController;
    if (!init) owner = kInit;
    else if (granted_ && type_ != 0 && req) owner = kWindow;
    else if (granted_ && type_ == 0) owner = kTracking;
    if (periods_.empty() || periods_.back().owner != owner) {
      if (!periods_.empty()) periods_.back().end = t - 1;
      periods_.push_back({owner, t, -1});
    }

    // The hand-back bound holds for a controller that sends REF first
    if (pending_ && top.dfi_cmd_valid && top.dfi_cmd_op != kOpRef && t >= pending_from_) {
      h_.fail("REF check: controller's first command after the %s at %lld is opcode %d, the "
              "testbench expects REF",
              pending_what_, static_cast<long long>(pending_from_), top.dfi_cmd_op);
      pending_ = false;
    }

    // REF on the DRAM port
    const std::vector<DramCommand>& commands = h_.dram().commands();
    if (!commands.empty() && commands.back().clock == t) {
      if (first_command_ < 0) first_command_ = t;
      if (commands.back().op == kOpRef) on_ref(t, timing);
    }

    // Clock by clock bound
    if (last_ref_ >= 0 && !flagged_) {
      int         bound = -1;
      const char* rule  = "";
      if (pending_) {
        bound = pending_bound_;
        rule  = "across the hand-back";
      } else if (owner == kInit) {
        bound = std::max(own_bound(), handback_bound(4));
        rule  = "while the slice owns the bus for initial training or a restore";
      } else if (owner == kWindow) {
        bound = std::max(own_bound(), handback_bound(ack_latency_ + 4));
        rule  = "while the slice owns the bus for a retrain or an eye scan";
      }
      if (bound >= 0 && t - last_ref_ > bound) {
        h_.fail("REF check: no REF on the DRAM port for %lld clocks after the REF of clock %lld "
                "%s, expected one within %d clocks (tREFI %d, tRFC %d, ACK_LATENCY %d)",
                static_cast<long long>(t - last_ref_), static_cast<long long>(last_ref_), rule,
                bound, timing.trefi, timing.trfc, ack_latency_);
        flagged_ = true;
      }
    }
  }

  Owner owner_at(int64_t clock) const {
    for (auto it = periods_.rbegin(); it != periods_.rend(); ++it) {
      if (it->start <= clock) return it->owner;
    }
    return kController;
  }

  // Any slice ownership for training, a restore, a retrain or a scan in (from, to]
  bool owned_in(int64_t from, int64_t to) const {
    for (auto it = periods_.rbegin(); it != periods_.rend(); ++it) {
      if (it->owner != kInit && it->owner != kWindow) continue;
      int64_t end = it->end < 0 ? INT64_MAX : it->end;
      if (it->start <= to && end > from) return true;
      if (end <= from) break;
    }
    return false;
  }

  void on_ref(int64_t t, const SliceTiming& timing) {
    const int64_t from_dfi = t - timing.dfi_to_dram();
    const bool    ctrl = std::find(dfi_refs_.begin(), dfi_refs_.end(), from_dfi) != dfi_refs_.end();
    const int64_t issue    = ctrl ? from_dfi : t - timing.cmd_delay;
    ++refs;
    if (ctrl) {
      ++ctrl_refs;
    } else {
      ++slice_refs;
      Owner owner = owner_at(issue);
      if (owner == kTracking) {
        h_.fail("REF check: slice REF on the DRAM port at %lld, issued at %lld inside the tracking "
                "window granted at %lld, expected none",
                static_cast<long long>(t), static_cast<long long>(issue),
                static_cast<long long>(grant_));
      } else if (owner == kController) {
        h_.fail("REF check: slice REF on the DRAM port at %lld, issued at %lld while the "
                "controller owns the bus, expected slice REFs only in training, a restore, a "
                "retrain or an eye scan",
                static_cast<long long>(t), static_cast<long long>(issue));
      }
      slice_issue_ = issue;

      // A REF issued before the hand-back can reach the port after it
      if (!handbacks.empty()) {
        Handback& back = handbacks.back();
        if (issue < back.clock && issue > back.slice_ref) {
          back.slice_ref = issue;
          h_.check(back.clock - issue >= timing.trfc,
                   "REF check: %s at %lld, %lld clocks after the slice issued a REF at %lld, "
                   "expected at least tRFC = %d",
                   back.what, static_cast<long long>(back.clock),
                   static_cast<long long>(back.clock - issue), static_cast<long long>(issue),
                   timing.trfc);
        }
      }
    }
    if (first_gap < 0 && first_command_ >= 0) first_gap = t - first_command_;

    if (!grants.empty() && grants.back().after < 0 && issue > grants.back().grant) {
      grants.back().before = last_ref_;
      grants.back().after  = t;
    }

    // The next REF was due tREFI after the last one, in issue clocks
    const bool crossing = pending_ && issue >= pending_from_;
    if (crossing) {
      Handback& back = handbacks.back();
      back.last_ref  = last_ref_;
      back.next_ref  = t;
      back.due       = last_ref_ < 0 ? -1 : last_ref_ + timing.trefi - timing.cmd_delay;
      pending_       = false;
      if (last_ref_ >= 0 && timing.trefi >= timing.trfc + back.margin) {
        h_.check(back.due - back.clock >= back.margin,
                 "REF check: %s at %lld with the next REF due at %lld (last REF on the DRAM port "
                 "at %lld, tREFI %d, CMD_DELAY %d), expected it due no sooner than %d clocks later",
                 back.what, static_cast<long long>(back.clock), static_cast<long long>(back.due),
                 static_cast<long long>(last_ref_), timing.trefi, timing.cmd_delay, back.margin);
      }
    }
    if (last_ref_ >= 0) {
      const int64_t spacing = t - last_ref_;
      h_.check(spacing >= timing.trfc,
               "REF check: %s REF at %lld %lld clocks after the REF of clock %lld, expected at "
               "least tRFC = %d",
               ctrl ? "controller" : "slice", static_cast<long long>(t),
               static_cast<long long>(spacing), static_cast<long long>(last_ref_), timing.trfc);
      if (crossing) {
        h_.check(spacing <= pending_bound_,
                 "REF check: REF at %lld %lld clocks after the REF of clock %lld across the %s at "
                 "%lld, expected at most %d (tREFI %d, tRFC %d, ACK_LATENCY %d)",
                 static_cast<long long>(t), static_cast<long long>(spacing),
                 static_cast<long long>(last_ref_), pending_what_,
                 static_cast<long long>(pending_from_), pending_bound_, timing.trefi, timing.trfc,
                 ack_latency_);
      } else if (owned_in(last_issue_, issue)) {
        worst_owned = std::max(worst_owned, spacing);
        h_.check(spacing <= own_bound(),
                 "REF check: REF at %lld %lld clocks after the REF of clock %lld while the slice "
                 "owns the bus, expected at most %d (tREFI %d, tRFC %d)",
                 static_cast<long long>(t), static_cast<long long>(spacing),
                 static_cast<long long>(last_ref_), own_bound(), timing.trefi, timing.trfc);
        if (!ctrl && !last_ctrl_ && timing.trefi < timing.trfc) {
          h_.check(spacing == timing.trfc,
                   "REF check: slice REFs at %lld and %lld are %lld clocks apart, expected tRFC "
                   "= %d with tREFI %d below it",
                   static_cast<long long>(last_ref_), static_cast<long long>(t),
                   static_cast<long long>(spacing), timing.trfc, timing.trefi);
        }
      }
    }
    last_ref_   = t;
    last_issue_ = issue;
    last_ctrl_  = ctrl;
    flagged_    = false;
  }

  void handback(const char* what, int64_t clock, int margin) {
    const SliceTiming& timing = h_.timing();
    if (slice_issue_ >= 0) {
      h_.check(clock - slice_issue_ >= timing.trfc,
               "REF check: %s at %lld, %lld clocks after the slice issued its last REF at %lld, "
               "expected at least tRFC = %d",
               what, static_cast<long long>(clock), static_cast<long long>(clock - slice_issue_),
               static_cast<long long>(slice_issue_), timing.trfc);
    }
    if (pending_) {
      h_.fail("REF check: %s at %lld with no REF since the %s at %lld", what,
              static_cast<long long>(clock), pending_what_, static_cast<long long>(pending_from_));
    }
    pending_       = true;
    pending_from_  = clock;
    pending_bound_ = handback_bound(margin);
    pending_what_  = what;
    handbacks.push_back({what, clock, margin, slice_issue_, last_ref_, -1, -1, pending_bound_});
  }

  void clear() {
    dfi_refs_.clear();
    periods_.clear();
    init_q_        = false;
    req_q_         = false;
    granted_       = false;
    pending_       = false;
    last_ref_      = -1;
    last_issue_    = -1;
    last_ctrl_     = false;
    slice_issue_   = -1;
    first_command_ = -1;
    flagged_       = false;
  }

  Harness&            h_;
  int                 ack_latency_ = 4;
  std::deque<int64_t> dfi_refs_;
  std::vector<Period> periods_;
  bool                init_q_        = false;
  bool                req_q_         = false;
  bool                granted_       = false;
  int64_t             grant_         = -1;
  int                 type_          = 0;
  bool                pending_       = false;
  int64_t             pending_from_  = -1;
  int                 pending_bound_ = 0;
  const char*         pending_what_  = "";
  int64_t             last_ref_      = -1;
  int64_t             last_issue_    = -1;
  bool                last_ctrl_     = false;
  int64_t             slice_issue_   = -1;
  int64_t             first_command_ = -1;
  bool                flagged_       = false;
};

// ============================================================================
// Configurations
// ============================================================================
struct RefCase {
  int  trefi;
  int  trfc;
  int  ack_latency;
  int  cmd_delay;
  int  rl;
  int  wl;
  bool restore;     // bring-up by RESTORE_START instead of training
  bool full_scan;   // scan to the end rather than abort it
  bool late_grant;  // retrain and scan granted when the controller's REF is due
  int  restart;     // RESTART_STEP of the retrain, 0 for the reset value
};

// tREFI around tRFC + ACK_LATENCY + 4, above, at and below it
const RefCase kRuleCases[] = {
    { 1024, 160, 4, 4,  8, 2, false, true,  false, 0},  //  1 default REFRESH
    {  166, 160, 1, 4,  8, 2, false, false, false, 0},  //  2 one above, ACK_LATENCY 1
    {  164, 160, 1, 4,  8, 2, false, false, false, 0},  //  3 one below, ACK_LATENCY 1
    {  169, 160, 4, 4,  8, 2, false, false, false, 0},  //  4 one above, ACK_LATENCY 4
    {  168, 160, 4, 4,  8, 2, false, false, false, 0},  //  5 at, ACK_LATENCY 4
    {  167, 160, 4, 4,  8, 2, false, false, false, 0},  //  6 one below, ACK_LATENCY 4
    {  173, 160, 8, 4,  8, 2, false, false, false, 0},  //  7 one above, ACK_LATENCY 8
    {  171, 160, 8, 4,  8, 2, false, false, false, 0},  //  8 one below, ACK_LATENCY 8
    {  163, 160, 8, 4,  8, 2, false, false, false, 0},  //  9 below tRFC + 4 too
    {  168, 160, 4, 4,  8, 2, true,  false, false, 0},  // 10 restore, at
    {  163, 160, 4, 4,  8, 2, true,  false, false, 0},  // 11 restore, below tRFC + 4
    { 1024, 160, 4, 4,  8, 2, false, false, true,  0},  // 12 late grant
    {  167, 160, 4, 4,  8, 2, false, false, true,  0},  // 13 late grant, one below
    { 1024, 160, 4, 4,  8, 2, false, false, true,  8},  // 14 commit-only retrain
    {  169, 160, 4, 4,  8, 2, false, false, true,  8},  // 15 commit-only, one above
    {  167, 160, 4, 4,  8, 2, false, false, false, 8},  // 16 commit-only, one below
};

// tREFI below tRFC
const RefCase kShortCases[] = {
    {  100, 160, 4, 4,  8, 2, false, false, false, 0},  //  1
    {    1,   3, 4, 4,  8, 2, false, false, false, 0},  //  2
    {    1,   3, 8, 1,  4, 4, false, false, false, 0},  //  3
    {  100, 160, 8, 4,  8, 2, true,  false, false, 0},  //  4 restore
    {  100, 160, 4, 4,  8, 2, false, false, true,  0},  //  5 late grant
    {  100, 160, 4, 4,  8, 2, false, false, true,  8},  //  6 commit-only retrain
};

// tREFI 2 and tRFC 1
const RefCase kCornerCases[] = {
    {    2,   1, 4, 1,  4, 4, false, true,  false, 0},  //  1 as the eye-scan refresh test
    {    2,   1, 8, 4,  8, 2, false, false, false, 0},  //  2
    {    2,   1, 1, 4,  8, 2, true,  false, false, 0},  //  3 restore
    {    2,   1, 4, 4,  8, 2, false, false, true,  0},  //  4 late grant
    {    2,   1, 8, 4,  8, 2, false, false, true,  8},  //  5 commit-only retrain
};

constexpr uint64_t kBringUpLimit = 600000;
constexpr uint64_t kWindowLimit  = 900000;
constexpr uint64_t kScanAbortMin = 200;

// ============================================================================
// Sequence
// ============================================================================
struct Run {
  Run(const TestArgs& args, const RefCase& c) : h(config(args)), check(h), rc(c) {}

  static HarnessConfig config(const TestArgs& args) {
    HarnessConfig config = HarnessConfig::seeded(args.seed);
    config.watchdog      = 4000000;
    return config;
  }

  Harness    h;
  RefChecker check;
  RefCase    rc;
};

// Waits for a request of a type to rise and fall, with the acknowledge low
bool run_window(Run& r, int type, const char* test, const char* what, uint64_t abort_after) {
  Harness& h = r.h;
  if (!h.run_until([&] { return h.phyupd_req() && h.phyupd_type() == type; }, 20000)) {
    h.fail("%s: no %s request (type %d) within 20000 clocks", test, what, type);
    return false;
  }
  int64_t rise = static_cast<int64_t>(h.now());
  if (abort_after > 0) {
    h.run(abort_after);
    if (h.phyupd_req()) h.apb().wr(PK_REG_CTRL, PK_CTRL_EYE_ABORT);
  }
  if (!h.run_until([&] { return !h.phyupd_req(); }, kWindowLimit)) {
    h.fail("%s: %s request from clock %lld still high after %llu clocks", test, what,
           static_cast<long long>(rise), static_cast<unsigned long long>(kWindowLimit));
    return false;
  }
  int64_t fall = static_cast<int64_t>(h.now());
  h.run_until([&] { return !h.dut().dfi_phyupd_ack; }, 64);
  h.note("%s: %s window from %lld to %lld, %lld clocks", test, what, static_cast<long long>(rise),
         static_cast<long long>(fall), static_cast<long long>(fall - rise));
  return true;
}

void tracking_windows(Run& r, const char* test, int count) {
  Harness& h = r.h;
  int      before = r.check.tracking;
  for (int i = 0; i < count; ++i) {
    h.run(37 + 53 * i);
    h.apb().wr(PK_REG_CTRL, PK_CTRL_UPDATE_REQ);
    if (!h.run_until([&] { return r.check.tracking > before + i && !h.phyupd_req(); }, 20000)) {
      h.fail("%s: tracking window %d of UPDATE_REQ not granted and ended within 20000 clocks",
             test, i);
      return;
    }
  }
}

void setup_case(Run& r, const RefCase& rc) {
  Harness&     h    = r.h;
  Controller&  ctrl = h.ctrl();
  SliceTiming& t    = h.timing();
  t.trefi           = rc.trefi;
  t.trfc            = rc.trfc;
  t.cmd_delay       = rc.cmd_delay;
  t.rl              = rc.rl;
  t.wl              = rc.wl;

  // The DRAM's own limit of 2 x tREFI cannot hold across a hand-back when the
  // specification lets the spacing there reach tRFC + ACK_LATENCY + 4, so the
  // DRAM model takes that figure and the checker the specification's bounds.
  const int handback = r.check.handback_bound(rc.ack_latency + 4);
  if (handback > 2 * rc.trefi) h.dram().set_refresh_limit(handback);

  ctrl.config().release       = rc.ack_latency;
  ctrl.config().ack_latency   = rc.ack_latency;
  ctrl.config().refresh_first = true;
  r.check.set_ack_latency(rc.ack_latency);

  h.reset();
  h.program_timing();
  h.disable_tracking();
  const int response = std::max(256, 2 * std::max(rc.trefi, rc.trfc) + 64);
  ctrl.config().resp_timeout = response;
  h.apb().wr(PK_REG_PHYUPD, PK_PHYUPD(response, 64, rc.ack_latency));
  h.apb().wr(PK_REG_PHYUPD_TIME, PK_PHYUPD_TIME(16, 16));
}

int run_case(const TestArgs& args, const RefCase& rc, const char* test) {
  Run         r(args, rc);
  Harness&    h    = r.h;
  Controller& ctrl = h.ctrl();
  setup_case(r, rc);
  const int handback = r.check.handback_bound(rc.ack_latency + 4);
  h.note("%s: tREFI %d, tRFC %d, ACK_LATENCY %d, CMD_DELAY %d, hand-back bounds %d (init) and %d "
         "(windows)",
         test, rc.trefi, rc.trfc, rc.ack_latency, rc.cmd_delay, r.check.handback_bound(4),
         handback);
  h.apb().wr(PK_REG_IRQ_ENABLE, 0x7FFu);

  // Bring-up
  uint64_t start = h.now();
  if (rc.restore) {
    h.restore(h.analytic_restore(h.default_gate()), h.default_gate(), kBringUpLimit);
  } else if (!h.train(test, 4000000, kBringUpLimit)) {
    return h.errors();
  }
  h.note("%s: %s took %llu clocks", test, rc.restore ? "restore" : "training",
         static_cast<unsigned long long>(h.now() - start));
  h.run(static_cast<uint64_t>(2 * handback + 64));

  // Tracking windows where the controller's refresh leaves room for them
  if (rc.trefi >= rc.trfc + 8) tracking_windows(r, test, 3);

  // Retrain from the programmed restart step
  if (rc.restart > 0) h.apb().field(PK_REG_TRAIN_CFG, PK_TRAIN_RESTART_LSB, 4, rc.restart);
  if (rc.late_grant) ctrl.config().grant = Grant::RefreshDue;
  h.apb().wr(PK_REG_CTRL, PK_CTRL_TRAIN_START);
  if (!run_window(r, 1, test, "retrain", 0)) return h.errors();
  h.read_latency();
  h.run(static_cast<uint64_t>(2 * handback + 64));

  // Eye scan, ended by EYE_ABORT at a seeded clock unless run to the end
  const int lane = static_cast<int>((args.seed * 7 + 3) % kRxLanes);
  h.apb().wr(PK_REG_EYE_CFG, static_cast<uint32_t>(lane) | (1u << 12));
  h.apb().wr(PK_REG_CTRL, PK_CTRL_EYE_START);
  uint64_t abort_after = rc.full_scan ? 0 : kScanAbortMin + (args.seed * 7919) % 6000;
  if (!run_window(r, 2, test, "eye scan", abort_after)) return h.errors();
  uint32_t eye      = h.apb().rd(PK_REG_EYE_STATUS);
  uint32_t expected = rc.full_scan ? PK_EYE_RESULT_COMPLETE : PK_EYE_RESULT_ABORTED;
  h.check(PK_EYE_RESULT(eye) == expected, "%s: EYE_STATUS.RESULT %u after the scan, expected %u",
          test, PK_EYE_RESULT(eye), expected);
  h.run(static_cast<uint64_t>(2 * handback + 64));
  ctrl.config().grant = Grant::Prompt;

  if (rc.trefi >= rc.trfc + 8) tracking_windows(r, test, 2);
  h.run(static_cast<uint64_t>(2 * handback + 64));

  // Summary
  const RefChecker& c = r.check;
  h.note("%s: %lld REF (%lld slice, %lld controller), largest spacing while the slice owned the "
         "bus %lld (bound %d), %d tracking windows, first REF %lld clocks after the first command",
         test, static_cast<long long>(c.refs), static_cast<long long>(c.slice_refs),
         static_cast<long long>(c.ctrl_refs), static_cast<long long>(c.worst_owned),
         c.own_bound(), c.tracking, static_cast<long long>(c.first_gap));
  for (const RefChecker::Handback& b : c.handbacks) {
    h.note("%s: %s at %lld, slice's last REF issued at %lld (%lld clocks before), next REF due "
           "%lld clocks after it, REF at %lld and %lld across it, spacing %lld (bound %d)",
           test, b.what, static_cast<long long>(b.clock), static_cast<long long>(b.slice_ref),
           static_cast<long long>(b.slice_ref >= 0 ? b.clock - b.slice_ref : -1),
           static_cast<long long>(b.due >= 0 ? b.due - b.clock : -1),
           static_cast<long long>(b.last_ref), static_cast<long long>(b.next_ref),
           static_cast<long long>(b.next_ref >= 0 ? b.next_ref - b.last_ref : -1), b.bound);
    h.check(b.next_ref >= 0, "%s: no REF after the %s at %lld", test, b.what,
            static_cast<long long>(b.clock));
  }
  for (const RefChecker::GrantGap& g : c.grants) {
    h.note("%s: grant at %lld, REF at %lld and %lld around it, spacing %lld", test,
           static_cast<long long>(g.grant), static_cast<long long>(g.before),
           static_cast<long long>(g.after), static_cast<long long>(g.after - g.before));
  }
  h.check(c.handbacks.size() == 3, "%s: %zu hand-backs seen, expected 3 (bring-up, retrain, "
          "eye scan)", test, c.handbacks.size());
  h.check(c.slice_refs > 0, "%s: no slice REF seen", test);
  h.finish();
  return h.errors();
}

// ============================================================================
// ref_rules, ref_short, ref_corner
// ============================================================================
// Each seed selects one row of a table. The slice is brought up by training
// or a restore, takes UPDATE_REQ tracking windows where the refresh leaves
// room, runs a retrain and an eye scan, and the REF checker watches it all.
// The controller drops its acknowledge ACK_LATENCY clocks after the request
// falls, the latest clock allowed, and sends REF as its first command after
// every hand-back. ref_rules puts tREFI around tRFC + ACK_LATENCY + 4,
// ref_short below tRFC and ref_corner at 2 with tRFC 1.
template <size_t N>
int run_table(const TestArgs& args, const RefCase (&table)[N], const char* test) {
  if (args.seed < 1 || args.seed > N) {
    std::printf("%s: seed %llu selects no configuration, 1 to %zu\n", test,
                static_cast<unsigned long long>(args.seed), N);
    return 1;
  }
  return run_case(args, table[args.seed - 1], test);
}

int test_ref_rules(const TestArgs& args) { return run_table(args, kRuleCases, "ref_rules"); }
int test_ref_short(const TestArgs& args) { return run_table(args, kShortCases, "ref_short"); }
int test_ref_corner(const TestArgs& args) { return run_table(args, kCornerCases, "ref_corner"); }

// ============================================================================
// ref_phase, ref_init_phase
// ============================================================================
// A hand-back window is often one clock wide, so a job must reach it in
// that clock for a threshold one clock off to show. ref_phase runs
// commit-only retrains, each started one clock later than the one before,
// over more than a REF period, so the commit step meets every phase of the
// slice's REFs. ref_init_phase delays RESTORE_START by the seed in clocks, so
// its seeds give the commit of a restore every phase.
const RefCase kPhaseCases[] = {
    {   10,   4, 2, 4,  8, 2, true,  false, false, 8},  //  1 tREFI = tRFC + ACK_LATENCY + 4
    {    6,   1, 1, 4,  8, 2, true,  false, false, 8},  //  2 tRFC 1, REF after the job's end
    {    6,   3, 4, 4,  8, 2, true,  false, false, 8},  //  3 no clock meets both rules
};

constexpr RefCase kInitPhaseCase = {8, 4, 4, 4, 8, 2, true, false, false, 8};  // tRFC + 4

int test_ref_phase(const TestArgs& args) {
  const char* test = "ref_phase";
  constexpr size_t kRows = sizeof(kPhaseCases) / sizeof(kPhaseCases[0]);
  if (args.seed < 1 || args.seed > kRows) {
    std::printf("%s: seed %llu selects no configuration, 1 to %zu\n", test,
                static_cast<unsigned long long>(args.seed), kRows);
    return 1;
  }
  const RefCase& rc = kPhaseCases[args.seed - 1];
  Run            r(args, rc);
  Harness&       h = r.h;
  setup_case(r, rc);
  const int handback = r.check.handback_bound(rc.ack_latency + 4);
  h.note("%s: tREFI %d, tRFC %d, ACK_LATENCY %d", test, rc.trefi, rc.trfc, rc.ack_latency);

  h.restore(h.analytic_restore(h.default_gate()), h.default_gate(), kBringUpLimit);
  h.run(static_cast<uint64_t>(2 * handback + 64));

  // Commit-only retrains, each started one clock later
  h.apb().field(PK_REG_TRAIN_CFG, PK_TRAIN_RESTART_LSB, 4, rc.restart);
  const int retrains = 2 * std::max(rc.trefi, rc.trfc) + 4;
  for (int i = 0; i < retrains; ++i) {
    h.run(static_cast<uint64_t>(2 * handback + 64 + i));
    h.apb().wr(PK_REG_CTRL, PK_CTRL_TRAIN_START);
    if (!run_window(r, 1, test, "retrain", 0)) return h.errors();
  }
  h.run(static_cast<uint64_t>(2 * handback + 64));

  const RefChecker& c = r.check;
  h.note("%s: %lld REF (%lld slice), %zu hand-backs", test, static_cast<long long>(c.refs),
         static_cast<long long>(c.slice_refs), c.handbacks.size());
  h.check(c.handbacks.size() == static_cast<size_t>(retrains + 1),
          "%s: %zu hand-backs seen, expected %d", test, c.handbacks.size(), retrains + 1);
  h.finish();
  return h.errors();
}

int test_ref_init_phase(const TestArgs& args) {
  const char*    test = "ref_init_phase";
  const RefCase& rc   = kInitPhaseCase;
  Run            r(args, rc);
  Harness&       h = r.h;
  setup_case(r, rc);
  const int handback = r.check.handback_bound(4);
  h.note("%s: tREFI %d, tRFC %d, RESTORE_START %llu clocks late", test, rc.trefi, rc.trfc,
         static_cast<unsigned long long>(args.seed));

  h.run(args.seed);
  h.restore(h.analytic_restore(h.default_gate()), h.default_gate(), kBringUpLimit);
  h.run(static_cast<uint64_t>(2 * handback + 64));

  h.check(r.check.handbacks.size() == 1, "%s: %zu hand-backs seen, expected 1", test,
          r.check.handbacks.size());
  h.finish();
  return h.errors();
}

}  // namespace

const std::vector<TestInfo>& ref_tests() {
  static const std::vector<TestInfo> list = {
      {"ref_rules", test_ref_rules, false},
      {"ref_short", test_ref_short, false},
      {"ref_corner", test_ref_corner, false},
      {"ref_phase", test_ref_phase, false},
      {"ref_init_phase", test_ref_init_phase, false},
  };
  return list;
}

}  // namespace pk

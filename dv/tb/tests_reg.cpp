// ============================================================================
// tests_reg.cpp : register map, reset state and termination tests
// ============================================================================
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <functional>
#include <random>
#include <string>
#include <vector>

#include "Vpk_slice.h"
#include "ctrl.h"
#include "harness.h"
#include "pk_regs.h"
#include "tests.h"

namespace pk {

const std::vector<TestInfo>& reg_tests();
const std::vector<TestInfo>& mut_tests();

namespace {

constexpr uint32_t kAllTerm    = (1u << kRxLanes) - 1;
constexpr int      kResetPhase = 2560;
constexpr int      kResetUpper = 88;
constexpr int      kResetLower = 40;
constexpr int      kResetWrite = 512;
constexpr uint64_t kTrainLimit = 400000;
constexpr int      kOffsetStep = 2;

// Training takes about 26,000 clocks, and an abandoned step adds one drain
constexpr uint64_t kStepTrainLimit = 100000;

// ============================================================================
// Register map
// ============================================================================
struct GlobalReg {
  const char* name;
  uint16_t    addr;
  bool        writable;
  uint32_t    reset;
  uint32_t    mask;  // bits that read back as written
};

// Reset values and fields of the global registers. CTRL, IRQ_STATUS and PROTO
// take writes that act, so they are kept out of the read-back sweep.
const GlobalReg kGlobals[] = {
    {"ID",           PK_REG_ID,           false, 0x504B0100u, 0},
    {"CTRL",         PK_REG_CTRL,         false, 0x00000000u, 0},
    {"TRAIN_CFG",    PK_REG_TRAIN_CFG,    true,  0x000211FEu, 0x000FF1FEu},
    {"STATUS",       PK_REG_STATUS,       false, 0x00000000u, 0},
    {"IRQ_STATUS",   PK_REG_IRQ_STATUS,   false, 0x00000000u, 0},
    {"IRQ_ENABLE",   PK_REG_IRQ_ENABLE,   true,  0x00000000u, 0x000007FFu},
    {"PROTO",        PK_REG_PROTO,        false, 0x00000000u, 0},
    {"TIMING",       PK_REG_TIMING,       false, 0x04042084u, 0},
    {"REFRESH",      PK_REG_REFRESH,      false, 0x00A00400u, 0},
    {"PHYUPD",       PK_REG_PHYUPD,       true,  0x04400100u, 0x0FFFFFFFu},
    {"PHYUPD_TIME",  PK_REG_PHYUPD_TIME,  true,  0x04000400u, 0xFFFFFFFFu},
    {"TERM",         PK_REG_TERM,         true,  0x0003FFFFu, 0x0003FFFFu},
    {"RETRAIN",      PK_REG_RETRAIN,      true,  0x00000003u, 0x0000000Fu},
    {"SWEEP",        PK_REG_SWEEP,        true,  0x0180800Fu, 0x07FFFFFFu},
    {"SPAN",         PK_REG_SPAN,         true,  0x00800080u, 0x03FF03FFu},
    {"PATTERN",      PK_REG_PATTERN,      true,  0x00000000u, 0x00000001u},
    {"VICTIM",       PK_REG_VICTIM,       true,  0x00000000u, 0x0003FFFFu},
    {"TRAIN_CLOCKS", PK_REG_TRAIN_CLOCKS, false, 0x00000000u, 0},
    {"RESTORE_GATE", PK_REG_RESTORE_GATE, true,  0x00000000u, 0x0000003Fu},
    {"TRACK",        PK_REG_TRACK,        true,  0x00402035u, 0x00FFFFFFu},
    {"VERIFY",       PK_REG_VERIFY,       true,  0x00000002u, 0x000000FFu},
    {"MON_CFG",      PK_REG_MON_CFG,      true,  0x0000010Au, 0x0000010Fu},
    {"LANE_ALARM",   PK_REG_LANE_ALARM,   true,  0x00000040u, 0x0000FFFFu},
    {"SLICE_ALARM",  PK_REG_SLICE_ALARM,  true,  0x00000100u, 0x0000FFFFu},
    {"ALARMS",       PK_REG_ALARMS,       false, 0x00000000u, 0},
    {"SLICE_WINDOW", PK_REG_SLICE_WINDOW, false, 0x00000000u, 0},
    {"CRC_RD0",      PK_REG_CRC_RD0,      false, 0x00000000u, 0},
    {"CRC_RD1",      PK_REG_CRC_RD1,      false, 0x00000000u, 0},
    {"CRC_WR0",      PK_REG_CRC_WR0,      false, 0x00000000u, 0},
    {"CRC_WR1",      PK_REG_CRC_WR1,      false, 0x00000000u, 0},
    {"EYE_CFG",      PK_REG_EYE_CFG,      true,  0x00000000u, 0x0000F11Fu},
    {"EYE_STATUS",   PK_REG_EYE_STATUS,   false, 0x00000000u, 0},
    {"LANE_PASS",    PK_REG_LANE_PASS,    false, 0x00000000u, 0},
    {"LANE_DEAD",    PK_REG_LANE_DEAD,    false, 0x00000000u, 0},
    {"LANE_CLAMP",   PK_REG_LANE_CLAMP,   false, 0x00000000u, 0},
    {"LANE_LIMIT",   PK_REG_LANE_LIMIT,   false, 0x00000000u, 0},
};

// Registers that only the slice sets, zero until something happens
const uint16_t kEventRegs[] = {PK_REG_STATUS,     PK_REG_IRQ_STATUS, PK_REG_PROTO,
                               PK_REG_ALARMS,     PK_REG_EYE_STATUS, PK_REG_LANE_PASS,
                               PK_REG_LANE_DEAD,  PK_REG_LANE_CLAMP, PK_REG_LANE_LIMIT,
                               PK_REG_TRAIN_CLOCKS};

const char* global_name(uint16_t addr) {
  if (addr == PK_REG_LATENCY) return "LATENCY";
  for (const GlobalReg& reg : kGlobals) {
    if (reg.addr == addr) return reg.name;
  }
  return "?";
}

uint32_t reset_rx() { return PK_LN_RX(kResetPhase, kResetUpper, kResetLower); }

uint32_t reset_tx(int lane) { return lane < kTxLanes ? static_cast<uint32_t>(kResetWrite) : 0u; }

// Every global reset value and the reset-state lane registers
void check_reset_values(Harness& h, const char* test) {
  Apb& apb = h.apb();
  for (const GlobalReg& reg : kGlobals) {
    uint32_t value = apb.rd(reg.addr);
    h.check(value == reg.reset, "%s: %s (0x%03x) reads 0x%08x, reset value 0x%08x", test,
            reg.name, reg.addr, value, reg.reset);
  }
  for (int lane = 0; lane < kRxLanes; ++lane) {
    uint32_t live_rx = apb.lane_rd(lane, PK_LN_LIVE_RX);
    uint32_t live_tx = apb.lane_rd(lane, PK_LN_LIVE_TX);
    h.check(live_rx == reset_rx(), "%s: lane %d LIVE_RX 0x%08x, reset setting 0x%08x", test, lane,
            live_rx, reset_rx());
    h.check(live_tx == reset_tx(lane), "%s: lane %d LIVE_TX 0x%08x, reset setting 0x%08x", test,
            lane, live_tx, reset_tx(lane));
    for (uint16_t offset : {PK_LN_EDGE_RX, PK_LN_EDGE_THR, PK_LN_EDGE_TX, PK_LN_ILLEGAL,
                            PK_LN_WINDOW}) {
      uint32_t value = apb.lane_rd(lane, offset);
      h.check(value == 0, "%s: lane %d register 0x%02x reads 0x%08x out of reset, expected 0",
              test, lane, offset, value);
    }
    uint32_t stat  = apb.lane_rd(lane, PK_LN_LANE_STAT);
    uint32_t flags = PK_LN_STAT_PASS | PK_LN_STAT_DEAD | PK_LN_STAT_CLAMP | PK_LN_STAT_LIMIT |
                     PK_LN_STAT_ALARM;
    h.check((stat & flags) == 0, "%s: lane %d LANE_STAT 0x%08x has a flag set out of reset", test,
            lane, stat);
  }
}

// AFE outputs at the reset settings of the specification
bool afe_at_reset(const AfeCodes& codes, uint32_t term) {
  for (int lane = 0; lane < kRxLanes; ++lane) {
    if (codes.rx_pi[lane] != (kResetPhase & 63) || codes.upper[lane] != kResetUpper ||
        codes.lower[lane] != kResetLower) {
      return false;
    }
  }
  for (int lane = 0; lane < kTxLanes; ++lane) {
    if (codes.tx_pi[lane] != (kResetWrite & 63)) return false;
  }
  return codes.term == term;
}

// ============================================================================
// reg_reset
// ============================================================================
// The slice-set registers read zero from the first access after reset and
// stay so while the slice idles untrained, and the AFE, DFI and DRAM ports
// stay quiet apart from the slice's own REF.
int test_reg_reset(const TestArgs& args) {
  const char* test = "reg_reset";
  Harness     h(HarnessConfig::seeded(args.seed));
  Apb&        apb = h.apb();

  // Ports while idle
  bool     watching = false, afe_ok = true, dfi_ok = true;
  uint64_t first_bad = 0;
  h.add_monitor([&] {
    if (!watching || h.in_reset()) return;
    bool afe = afe_at_reset(h.codes(), kAllTerm) && !h.tx_en();
    bool dfi = !h.init_complete() && !h.phyupd_req() && !h.irq() && !h.rddata_valid();
    if ((!afe && afe_ok) || (!dfi && dfi_ok)) first_bad = h.now();
    afe_ok = afe_ok && afe;
    dfi_ok = dfi_ok && dfi;
  });

  for (int round = 0; round < 2; ++round) {
    h.reset();
    uint64_t released = h.now();
    watching          = true;
    afe_ok            = true;
    dfi_ok            = true;

    // First accesses out of reset, back to back
    for (uint16_t addr : kEventRegs) {
      uint32_t value = apb.rd(addr);
      h.check(value == 0, "%s: %s reads 0x%08x %llu clocks after reset, expected 0", test,
              global_name(addr), value, static_cast<unsigned long long>(h.now() - released));
    }
    check_reset_values(h, test);

    size_t commands = h.dram().commands().size();
    for (int poll = 0; poll < 40; ++poll) {
      for (uint16_t addr : kEventRegs) {
        uint32_t value = apb.rd(addr);
        if (!h.check(value == 0, "%s: %s reads 0x%08x at clock %llu of an idle slice", test,
                     global_name(addr), value,
                     static_cast<unsigned long long>(h.now() - released))) {
          poll = 40;
          break;
        }
      }
      h.run(50);
    }
    int slice_commands = 0, refreshes = 0;
    for (size_t i = commands; i < h.dram().commands().size(); ++i) {
      const DramCommand& command = h.dram().commands()[i];
      if (command.op == kOpRef) ++refreshes;
      else ++slice_commands;
    }
    h.note("%s: round %d, %llu idle clocks, %d REF and %d other DRAM commands", test, round,
           static_cast<unsigned long long>(h.now() - released), refreshes, slice_commands);
    h.check(afe_ok, "%s: AFE outputs left their reset settings at clock %llu", test,
            static_cast<unsigned long long>(first_bad));
    h.check(dfi_ok, "%s: a DFI output or irq rose at clock %llu of an idle slice", test,
            static_cast<unsigned long long>(first_bad));
    h.check(slice_commands == 0, "%s: %d DRAM commands other than REF before TRAIN_START", test,
            slice_commands);
    watching = false;

    // Every writable register away from its reset value, so the second
    // round shows that reset restores it
    for (const GlobalReg& reg : kGlobals) {
      if (reg.writable) apb.wr(reg.addr, ~reg.reset & reg.mask);
    }
    apb.wr(PK_REG_TIMING, PK_TIMING(2, 12, 6, 3, 9));
    apb.wr(PK_REG_REFRESH, PK_REFRESH(777, 55));
    for (int lane = 0; lane < kRxLanes; ++lane) {
      apb.lane_wr(lane, PK_LN_EDGE_RX, PK_LN_EDGE_RX_V(1000 + lane, 2000 + lane));
      apb.lane_wr(lane, PK_LN_EDGE_THR, PK_LN_EDGE_THR_V(60, 110, 10, 60));
      apb.lane_wr(lane, PK_LN_EDGE_TX, PK_LN_EDGE_TX_V(400, 600));
    }
    h.run(10);
  }
  h.finish();
  return h.errors();
}

// ============================================================================
// latency_reset
// ============================================================================
// LATENCY holds its reset value of zero until training or a restore
// publishes the latencies with dfi_init_complete.
int test_latency_reset(const TestArgs& args) {
  const char* test = "latency_reset";
  Harness     h(HarnessConfig::seeded(args.seed));
  Apb&        apb = h.apb();
  h.reset();
  uint64_t released = h.now();
  int      wrong    = 0;
  uint32_t seen     = 0;
  for (int poll = 0; poll < 20; ++poll) {
    uint32_t value = apb.rd(PK_REG_LATENCY);
    if (value != 0 && wrong++ == 0) seen = value;
    h.run(20);
  }
  h.check(wrong == 0, "%s: LATENCY reads 0x%08x in %d of 20 reads before dfi_init_complete, "
                      "reset value 0",
          test, seen, wrong);
  h.note("%s: %d of 20 LATENCY reads nonzero in %llu clocks after reset", test, wrong,
         static_cast<unsigned long long>(h.now() - released));

  // Published with dfi_init_complete, checked by the harness
  h.program_timing();
  h.disable_tracking();
  h.restore_analytic();
  uint32_t latency = apb.rd(PK_REG_LATENCY);
  h.note("%s: LATENCY 0x%08x after the restore, gate %d", test, latency, h.restored_gate());
  h.check(static_cast<int>(PK_LATENCY_GATE(latency)) == h.restored_gate(),
          "%s: LATENCY.GATE %u after a restore with RESTORE_GATE %d", test,
          PK_LATENCY_GATE(latency), h.restored_gate());
  h.finish();
  return h.errors();
}

// ============================================================================
// reg_access
// ============================================================================
int test_reg_access(const TestArgs& args) {
  const char*     test = "reg_access";
  Harness         h(HarnessConfig::seeded(args.seed));
  Apb&            apb = h.apb();
  std::mt19937_64 rng(args.seed * 977 + 3);
  h.reset();

  // Read-write globals, every field at all ones, zero and random values
  std::vector<uint32_t> patterns = {0xFFFFFFFFu, 0x00000000u, 0xA5A5A5A5u, 0x5A5A5A5Au};
  for (int i = 0; i < 4; ++i) patterns.push_back(static_cast<uint32_t>(rng()));
  for (const GlobalReg& reg : kGlobals) {
    if (!reg.writable) continue;
    for (uint32_t pattern : patterns) {
      bool error = false;
      apb.write(reg.addr, pattern, &error);
      uint32_t value = apb.rd(reg.addr);
      h.check(!error && value == (pattern & reg.mask),
              "%s: %s written 0x%08x reads 0x%08x (error %d), expected 0x%08x", test, reg.name,
              pattern, value, error, pattern & reg.mask);
    }
    apb.wr(reg.addr, reg.reset);
  }

  // TIMING and REFRESH take values in range only, a refused write keeping
  // the old value
  struct TimingCase {
    int  cmd_delay, rl, wl, wcrcl, settle;
    bool taken;
  };
  const TimingCase timings[] = {
      {1, 4, 4, 1, 0, true},    {8, 16, 8, 8, 15, true},  {4, 8, 1, 4, 4, true},
      {2, 13, 3, 7, 9, true},   {0, 8, 2, 4, 4, false},   {9, 8, 2, 4, 4, false},
      {4, 3, 2, 4, 4, false},   {4, 17, 2, 4, 4, false},  {4, 8, 0, 4, 4, false},
      {4, 8, 9, 4, 4, false},   {4, 8, 2, 0, 4, false},   {4, 8, 2, 9, 4, false},
      {1, 8, 3, 4, 4, false},   {3, 8, 1, 4, 4, false},   {4, 31, 15, 15, 4, false},
  };
  uint32_t expected = apb.rd(PK_REG_TIMING);
  for (const TimingCase& c : timings) {
    uint32_t word  = PK_TIMING(c.cmd_delay, c.rl, c.wl, c.wcrcl, c.settle);
    bool     error = false;
    apb.write(PK_REG_TIMING, word | 0xF0F00E00u, &error);
    if (c.taken) expected = word;
    uint32_t value = apb.rd(PK_REG_TIMING);
    h.check(!error && value == expected,
            "%s: TIMING CMD_DELAY %d RL %d WL %d WCRCL %d SETTLE %d %s, reads 0x%08x (error %d), "
            "expected 0x%08x",
            test, c.cmd_delay, c.rl, c.wl, c.wcrcl, c.settle, c.taken ? "taken" : "refused", value,
            error, expected);
  }
  const uint32_t refreshes[][3] = {{1, 1, 1},         {65535, 65535, 1}, {0, 160, 0},
                                   {1024, 0, 0},      {0x1234, 0x9876, 1}, {0, 0, 0}};
  expected = apb.rd(PK_REG_REFRESH);
  for (const auto& c : refreshes) {
    uint32_t word  = PK_REFRESH(c[0], c[1]);
    bool     error = false;
    apb.write(PK_REG_REFRESH, word, &error);
    if (c[2]) expected = word;
    uint32_t value = apb.rd(PK_REG_REFRESH);
    h.check(!error && value == expected,
            "%s: REFRESH tREFI %u tRFC %u, reads 0x%08x (error %d), expected 0x%08x", test, c[0],
            c[1], value, error, expected);
  }
  apb.wr(PK_REG_TIMING, 0x04042084u);
  apb.wr(PK_REG_REFRESH, 0x00A00400u);

  // Lane registers, phases kept inside 0 to 5,183
  auto random_phase = [&] { return static_cast<uint32_t>(rng() % 5184); };
  for (int lane = 0; lane < kRxLanes; ++lane) {
    std::vector<uint32_t> rx_words = {PK_LN_RX(0, 0, 0), PK_LN_RX(5183, 127, 127),
                                      PK_LN_RX(random_phase(), rng(), rng()) | 0x80808000u};
    std::vector<uint32_t> tx_words = {0u, 0x3FFu, static_cast<uint32_t>(rng()) | 0xFC00u};
    std::vector<uint32_t> edge_rx  = {0u, PK_LN_EDGE_RX_V(5183, 5183),
                                      PK_LN_EDGE_RX_V(random_phase(), random_phase())};
    std::vector<uint32_t> edge_thr = {0u, 0x7F7F7F7Fu, static_cast<uint32_t>(rng())};
    std::vector<uint32_t> edge_tx  = {0u, 0x03FF03FFu, static_cast<uint32_t>(rng())};
    struct LaneCase {
      const char*                  name;
      uint16_t                     offset;
      const std::vector<uint32_t>* words;
      uint32_t                     mask;
    };
    uint32_t tx_mask = lane < kTxLanes ? 0x3FFu : 0u;
    const LaneCase cases[] = {
        {"SHADOW_RX", PK_LN_SHADOW_RX, &rx_words, 0x7F7F1FFFu},
        {"SHADOW_TX", PK_LN_SHADOW_TX, &tx_words, tx_mask},
        {"RESTORE_RX", PK_LN_RESTORE_RX, &rx_words, 0x7F7F1FFFu},
        {"RESTORE_TX", PK_LN_RESTORE_TX, &tx_words, tx_mask},
        {"EDGE_RX", PK_LN_EDGE_RX, &edge_rx, 0x1FFF1FFFu},
        {"EDGE_THR", PK_LN_EDGE_THR, &edge_thr, 0x7F7F7F7Fu},
        {"EDGE_TX", PK_LN_EDGE_TX, &edge_tx, lane < kTxLanes ? 0x03FF03FFu : 0u},
    };
    for (const LaneCase& c : cases) {
      for (uint32_t word : *c.words) {
        bool error = false;
        apb.write(static_cast<uint16_t>(PK_LANE_BASE(lane) + c.offset), word, &error);
        uint32_t value = apb.lane_rd(lane, c.offset);
        h.check(!error && value == (word & c.mask),
                "%s: lane %d %s written 0x%08x reads 0x%08x (error %d), expected 0x%08x", test,
                lane, c.name, word, value, error, word & c.mask);
      }
    }

    // Overrides leave live alone before training
    h.check(apb.lane_rd(lane, PK_LN_LIVE_RX) == reset_rx(), "%s: lane %d LIVE_RX moved by writes",
            test, lane);
    h.check(apb.lane_rd(lane, PK_LN_LIVE_TX) == reset_tx(lane),
            "%s: lane %d LIVE_TX moved by writes", test, lane);
  }

  // Read-only registers ignore writes without error
  std::vector<uint16_t> read_only;
  for (const GlobalReg& reg : kGlobals) {
    if (!reg.writable && reg.addr != PK_REG_CTRL && reg.addr != PK_REG_TIMING &&
        reg.addr != PK_REG_REFRESH && reg.addr != PK_REG_IRQ_STATUS && reg.addr != PK_REG_PROTO)
      read_only.push_back(reg.addr);
  }
  read_only.push_back(PK_REG_LATENCY);
  for (uint16_t addr : read_only) {
    uint32_t before = apb.rd(addr);
    bool     error  = false;
    apb.write(addr, ~before, &error);
    uint32_t after = apb.rd(addr);
    h.check(!error && after == before, "%s: read-only %s written, reads 0x%08x (error %d), was 0x%08x",
            test, global_name(addr), after, error, before);
  }
  for (int lane : {0, 9, 16, 17}) {
    for (uint16_t offset : {PK_LN_LIVE_RX, PK_LN_LIVE_TX, PK_LN_PREV_RX, PK_LN_PREV_TX,
                            PK_LN_OFFSET, PK_LN_LANE_STAT, PK_LN_ILLEGAL, PK_LN_WINDOW}) {
      uint32_t before = apb.lane_rd(lane, offset);
      bool     error  = false;
      apb.write(static_cast<uint16_t>(PK_LANE_BASE(lane) + offset), ~before, &error);
      uint32_t after = apb.lane_rd(lane, offset);
      h.check(!error && after == before,
              "%s: lane %d read-only 0x%02x written, reads 0x%08x (error %d), was 0x%08x", test,
              lane, offset, after, error, before);
    }
  }

  // W1C registers with nothing set and the W1S register read zero
  for (uint16_t addr : {PK_REG_IRQ_STATUS, PK_REG_PROTO}) {
    apb.wr(addr, 0xFFFFFFFFu);
    uint32_t value = apb.rd(addr);
    h.check(value == 0, "%s: %s reads 0x%08x after a clearing write", test, global_name(addr),
            value);
  }
  apb.wr(PK_REG_CTRL, PK_CTRL_MON_CLEAR);
  uint32_t ctrl = apb.rd(PK_REG_CTRL);
  h.check(ctrl == 0, "%s: CTRL reads 0x%08x after MON_CLEAR", test, ctrl);

  // Addresses outside the map
  const uint16_t unmapped[] = {0x0038u, 0x003Cu, 0x0058u, 0x005Cu, 0x0068u, 0x007Cu,
                               0x00A4u, 0x00BCu, 0x00C8u, 0x00DCu, 0x00F0u, 0x00FCu,
                               0x0580u, 0x05B8u, 0x07FCu, 0xA000u, 0xFFFCu};
  for (uint16_t addr : unmapped) {
    bool     read_error = false, write_error = false;
    uint32_t value = apb.read(addr, &read_error);
    apb.write(addr, 0xFFFFFFFFu, &write_error);
    h.check(read_error && value == 0,
            "%s: read of unmapped 0x%04x gave 0x%08x with pslverr %d, expected 0 with pslverr",
            test, addr, value, read_error);
    h.check(write_error, "%s: write to unmapped 0x%04x completed without pslverr", test, addr);
  }

  // Eye-scan RAM reads without error while no scan runs
  for (uint16_t addr : {PK_EYE_RAM_BASE, 0x8004u, 0x9FFCu}) {
    bool error = false;
    apb.read(addr, &error);
    h.check(!error, "%s: eye RAM read at 0x%04x gave pslverr with no scan running", test, addr);
  }

  // Registers written back to their reset values read them again
  for (const GlobalReg& reg : kGlobals) {
    uint32_t value = apb.rd(reg.addr);
    h.check(value == reg.reset, "%s: %s reads 0x%08x at the end, reset value 0x%08x", test,
            reg.name, value, reg.reset);
  }
  h.note("%s: %llu APB accesses", test, static_cast<unsigned long long>(apb.accesses()));
  h.finish();
  return h.errors();
}

// ============================================================================
// Termination
// ============================================================================
// afe_term_en follows TERM in every clock outside the offset step. Each
// STATUS poll during training records the port, and it is checked when two
// polls in a row read the same step other than the offset step.
struct TermWatch {
  int      checked = 0;
  int      wrong   = 0;
  uint64_t first   = 0;
  uint32_t seen    = 0;
  uint32_t want    = 0;
  int      step    = 0;
};

void term_follows(Harness& h, TermWatch& watch, uint32_t term, int clocks) {
  for (int i = 0; i < clocks; ++i) {
    h.tick();
    ++watch.checked;
    if (h.codes().term != term) {
      if (watch.wrong++ == 0) {
        watch.first = h.now();
        watch.seen  = h.codes().term;
        watch.want  = term;
      }
    }
  }
}

struct TrainPolls {
  bool     done    = false;
  uint64_t clocks  = 0;
  int      polls   = 0;
  int      outside = 0;  // polls judged outside the offset step
  std::vector<int> steps;
};

// Runs training to dfi_init_complete, polling STATUS and checking the
// termination port against TERM outside the offset step. The hook runs once
// per poll and may drive the controller.
TrainPolls train_watched(Harness& h, TermWatch& watch, uint32_t term,
                         const std::function<void(int step)>& hook = nullptr,
                         uint64_t limit = kTrainLimit) {
  TrainPolls result;
  Apb&       apb   = h.apb();
  uint64_t   start = h.now();
  h.set_watchdog(limit + 100000);
  apb.wr(PK_REG_CTRL, PK_CTRL_TRAIN_START);
  int previous = -1;
  while (h.now() - start < limit + 20000) {
    uint32_t status = apb.rd(PK_REG_STATUS);
    uint32_t port   = h.codes().term;
    int      step   = static_cast<int>((status >> PK_STATUS_STEP_LSB) & 0xF);
    bool     busy   = (status & PK_STATUS_TRAINING) != 0;
    ++result.polls;
    if (busy && (result.steps.empty() || result.steps.back() != step)) result.steps.push_back(step);
    if (busy && step != kOffsetStep && previous == step) {
      ++result.outside;
      ++watch.checked;
      if (port != term && watch.wrong++ == 0) {
        watch.first = h.now();
        watch.seen  = port;
        watch.want  = term;
        watch.step  = step;
      }
    }
    previous = busy ? step : -1;
    if (hook) hook(busy ? step : -1);
    if (h.init_complete()) {
      result.done = true;
      break;
    }
  }
  result.clocks = h.now() - start;
  if (result.done) h.read_latency();
  return result;
}

void report_term(Harness& h, const TermWatch& watch, const char* test, const char* phase) {
  h.note("%s: %s, afe_term_en checked %d times, %d wrong", test, phase, watch.checked, watch.wrong);
  h.check(watch.wrong == 0,
          "%s: %s, afe_term_en 0x%05x at clock %llu (step %d), TERM 0x%05x, outside the offset "
          "step",
          test, phase, watch.seen, static_cast<unsigned long long>(watch.first), watch.step,
          watch.want);
}

// Every lane passed or is dead, and a passing lane sits at the channel
// model's analytic centres
void check_trained(Harness& h, const char* test) {
  Apb&     apb  = h.apb();
  uint32_t pass = apb.rd(PK_REG_LANE_PASS);
  uint32_t dead = apb.rd(PK_REG_LANE_DEAD);
  h.check((pass | dead) == kAllTerm && (pass & dead) == 0,
          "%s: LANE_PASS 0x%05x and LANE_DEAD 0x%05x do not split the lanes", test, pass, dead);
  TrainedError error = h.check_trained(test, pass);
  for (int lane = 0; lane < kRxLanes; ++lane) {
    if ((pass >> lane) & 1u) continue;
    const std::array<double, kSettingKinds>& off = error.lane[lane];
    uint32_t stat = apb.lane_rd(lane, PK_LN_LANE_STAT);
    h.note("%s: lane %d not passed, LANE_STAT 0x%03x (failing step %u), read phase %+.1f, "
           "write phase %+.1f steps, thresholds %+.1f/%+.1f codes from the centre",
           test, lane, stat, PK_LN_STAT_STEP(stat), off[kReadPhase], off[kWritePhase],
           off[kUpperCode], off[kLowerCode]);
  }
  double worst_phase = std::max(error.worst[kReadPhase], error.worst[kWritePhase]);
  double worst_code  = std::max(error.worst[kUpperCode], error.worst[kLowerCode]);
  h.note("%s: gate %d, LANE_PASS 0x%05x, LANE_DEAD 0x%05x, passing lanes' largest phase error "
         "%.2f steps, threshold error %.2f codes",
         test, h.restored_gate(), pass, dead, worst_phase, worst_code);
}

// ============================================================================
// reg_term
// ============================================================================
int test_reg_term(const TestArgs& args) {
  const char*     test = "reg_term";
  Harness         h(HarnessConfig::seeded(args.seed));
  Apb&            apb = h.apb();
  std::mt19937_64 rng(args.seed * 7919 + 11);
  h.reset();

  // Untrained slice, TERM written and followed at once
  TermWatch idle;
  term_follows(h, idle, kAllTerm, 20);
  for (uint32_t term : {0x2AAAAu, 0x15555u, 0u, static_cast<uint32_t>(rng()) & kAllTerm,
                        kAllTerm, 0x0FF00u}) {
    apb.wr(PK_REG_TERM, term);
    h.run(2);
    term_follows(h, idle, term, 200);
  }
  report_term(h, idle, test, "before training");

  // Training with some lanes unterminated
  uint32_t term = 0x3C3C3u;
  apb.wr(PK_REG_TERM, term);
  h.program_timing();
  h.disable_tracking();
  TermWatch  during;
  TrainPolls polls = train_watched(h, during, term);
  std::string line;
  for (int step : polls.steps) line += " " + std::to_string(step);
  h.note("%s: training took %llu clocks, %d STATUS polls, %d outside the offset step, steps%s",
         test, static_cast<unsigned long long>(polls.clocks), polls.polls, polls.outside,
         line.c_str());
  if (!h.check(polls.done, "%s: training not complete within %llu clocks", test,
               static_cast<unsigned long long>(kTrainLimit))) {
    return h.errors();
  }
  h.check(polls.outside > 0, "%s: no STATUS poll fell outside the offset step", test);
  report_term(h, during, test, "during training");

  TermWatch after;
  term_follows(h, after, term, 200);
  for (uint32_t next : {kAllTerm, 0x00F0Fu, static_cast<uint32_t>(rng()) & kAllTerm}) {
    apb.wr(PK_REG_TERM, next);
    h.run(2);
    term_follows(h, after, next, 200);
  }
  apb.wr(PK_REG_TERM, kAllTerm);
  h.run(2);
  report_term(h, after, test, "after training");
  check_trained(h, test);
  h.finish();
  return h.errors();
}

// ============================================================================
// cmd_in_training
// ============================================================================
// The controller issues a RD in each of 16 clocks while the slice trains, in
// the offset step and again in the threshold step. Each command is passed
// through and flagged, a slice command that meets one is held and its step
// abandoned, and training still completes.
int test_cmd_in_training(const TestArgs& args) {
  const char* test = "cmd_in_training";
  Harness     h(HarnessConfig::seeded(args.seed));
  Apb&        apb  = h.apb();
  Controller& ctrl = h.ctrl();
  h.reset();
  uint32_t term = kAllTerm;
  apb.wr(PK_REG_IRQ_ENABLE, PK_IRQ_PROTO);
  h.program_timing();
  h.disable_tracking();

  const int targets[] = {kOffsetStep, 4};
  size_t    next      = 0;
  int       floods    = 0;
  uint64_t  flood_at[2] = {0, 0};
  size_t    slice_seen  = 0;
  auto      flood = [&](int step) {
    if (next >= 2 || step != targets[next]) return;
    flood_at[next] = h.now();
    size_t mark    = h.dram().commands().size();
    for (int i = 0; i < 16; ++i) {
      ctrl.raw_command(kOpRd, 64u * static_cast<uint32_t>(i));
      h.tick();
    }
    h.run(static_cast<uint64_t>(h.timing().cmd_delay) + 4);
    for (size_t i = mark; i < h.dram().commands().size(); ++i) {
      if (h.dram().commands()[i].op != kOpRd && h.dram().commands()[i].op != kOpRef) ++slice_seen;
    }
    ++floods;
    ++next;
  };

  TermWatch  during;
  TrainPolls polls = train_watched(h, during, term, flood);
  std::string line;
  for (int step : polls.steps) line += " " + std::to_string(step);
  h.note("%s: commands at clocks %llu (step %d) and %llu (step %d), %zu slice commands on the "
         "DRAM port among them",
         test, static_cast<unsigned long long>(flood_at[0]), targets[0],
         static_cast<unsigned long long>(flood_at[1]), targets[1], slice_seen);
  h.note("%s: training took %llu clocks, steps%s", test,
         static_cast<unsigned long long>(polls.clocks), line.c_str());
  h.check(floods == 2, "%s: only %d of 2 command bursts issued, steps %d and %d not both seen",
          test, floods, targets[0], targets[1]);
  if (!h.check(polls.done, "%s: training not complete within %llu clocks after commands in "
                           "training",
               test, static_cast<unsigned long long>(kTrainLimit))) {
    return h.errors();
  }

  uint32_t proto = apb.rd(PK_REG_PROTO);
  uint32_t irq   = apb.rd(PK_REG_IRQ_STATUS);
  h.note("%s: PROTO 0x%x, IRQ_STATUS 0x%03x, irq %d", test, proto, irq, h.irq());
  h.check(proto & PK_PROTO_CMD_OWNED, "%s: PROTO 0x%x, bit 0 not set by commands in training",
          test, proto);
  h.check((irq & PK_IRQ_PROTO) && h.irq(), "%s: PROTO interrupt not raised (IRQ_STATUS 0x%03x)",
          test, irq);
  h.check(irq & PK_IRQ_TRAIN_DONE, "%s: no TRAIN_DONE (IRQ_STATUS 0x%03x)", test, irq);
  apb.wr(PK_REG_PROTO, proto);
  apb.wr(PK_REG_IRQ_STATUS, irq);
  proto = apb.rd(PK_REG_PROTO);
  h.check(proto == 0, "%s: PROTO 0x%x after clearing", test, proto);

  report_term(h, during, test, "during training");
  TermWatch after;
  term_follows(h, after, term, 500);
  report_term(h, after, test, "after training");
  check_trained(h, test);
  h.finish();
  return h.errors();
}

// ============================================================================
// cmd_in_late_step
// ============================================================================
// The controller issues a RD in each of 16 clocks in the threshold step, the
// fourth. The slice holds its own commands, abandons the step, waits for its
// bursts to drain and runs the step again, so training completes within
// 100,000 clocks with the RDs flagged.
int test_cmd_in_late_step(const TestArgs& args) {
  const char* test = "cmd_in_late_step";
  Harness     h(HarnessConfig::seeded(args.seed));
  Apb&        apb  = h.apb();
  Controller& ctrl = h.ctrl();
  h.reset();
  uint32_t term = kAllTerm;
  apb.wr(PK_REG_IRQ_ENABLE, PK_IRQ_PROTO);
  h.program_timing();
  h.disable_tracking();

  const int kStep    = 4;
  bool      flooded  = false;
  uint64_t  flood_at = 0;
  auto      flood    = [&](int step) {
    if (flooded || step != kStep) return;
    flood_at = h.now();
    for (int i = 0; i < 16; ++i) {
      ctrl.raw_command(kOpRd, 64u * static_cast<uint32_t>(i));
      h.tick();
    }
    h.run(static_cast<uint64_t>(h.timing().cmd_delay) + 4);
    flooded = true;
  };

  TermWatch  during;
  TrainPolls polls = train_watched(h, during, term, flood, kStepTrainLimit);
  std::string line;
  for (int step : polls.steps) line += " " + std::to_string(step);
  h.note("%s: commands at clock %llu, training took %llu clocks, steps%s", test,
         static_cast<unsigned long long>(flood_at), static_cast<unsigned long long>(polls.clocks),
         line.c_str());
  h.check(flooded, "%s: step %d not seen, no commands issued", test, kStep);
  if (!h.check(polls.done, "%s: training not complete within %llu clocks after commands in step %d",
               test, static_cast<unsigned long long>(kStepTrainLimit), kStep)) {
    return h.errors();
  }

  uint32_t proto = apb.rd(PK_REG_PROTO);
  uint32_t irq   = apb.rd(PK_REG_IRQ_STATUS);
  h.note("%s: PROTO 0x%x, IRQ_STATUS 0x%03x", test, proto, irq);
  h.check(proto & PK_PROTO_CMD_OWNED, "%s: PROTO 0x%x, bit 0 not set by commands in training",
          test, proto);
  h.check(irq & PK_IRQ_PROTO, "%s: PROTO interrupt not raised (IRQ_STATUS 0x%03x)", test, irq);

  report_term(h, during, test, "during training");
  check_trained(h, test);
  h.finish();
  return h.errors();
}

// ============================================================================
// wrdata_rule
// ============================================================================
// Write data with no WR, first alone and then two clocks behind the data of
// a WR, and a WR with no write data. Each sets PROTO bit 2 and its
// interrupt. The stray write CRCs are dropped, so the WR with data and the
// writes after it compare clean, and the WR without data counts one failure
// in each of CRC_WR0 and CRC_WR1.
int test_wrdata_rule(const TestArgs& args) {
  const char* test = "wrdata_rule";
  Harness     h(HarnessConfig::seeded(args.seed));
  Apb&        apb  = h.apb();
  Controller& ctrl = h.ctrl();
  Vpk_slice&  top  = h.dut();
  h.reset();
  h.program_timing();
  h.disable_tracking();
  h.restore_analytic();
  apb.wr(PK_REG_IRQ_ENABLE, PK_IRQ_PROTO);
  h.note("%s: tWRLAT %d", test, ctrl.wrlat());

  auto write_counts = [&](uint32_t want, const char* step) {
    uint32_t group0 = apb.rd(PK_REG_CRC_WR0);
    uint32_t group1 = apb.rd(PK_REG_CRC_WR1);
    h.note("%s: %s: CRC_WR0 %u, CRC_WR1 %u", test, step, group0, group1);
    h.check(group0 == want && group1 == want, "%s: %s: CRC_WR0 %u, CRC_WR1 %u, expected %u",
            test, step, group0, group1, want);
  };
  auto clean_traffic = [&](uint32_t base, const char* step) {
    uint64_t checked = ctrl.reads_checked();
    for (uint32_t i = 0; i < 8; ++i) ctrl.write(base + 64u * i, ctrl.random_burst());
    h.run(ctrl.config().hazard + 8);
    for (uint32_t i = 0; i < 8; ++i) ctrl.read(base + 64u * i);
    ctrl.drain();
    h.run(64);
    h.check(ctrl.reads_checked() - checked == 8, "%s: %s: %llu of 8 reads checked", test, step,
            static_cast<unsigned long long>(ctrl.reads_checked() - checked));
    uint32_t proto = apb.rd(PK_REG_PROTO);
    h.check(proto == 0, "%s: %s: PROTO 0x%x", test, step, proto);
    write_counts(0, step);
  };
  auto flagged = [&](const char* step) {
    uint32_t proto = apb.rd(PK_REG_PROTO);
    uint32_t irq   = apb.rd(PK_REG_IRQ_STATUS);
    h.note("%s: %s: PROTO 0x%x, IRQ_STATUS 0x%03x, irq %d", test, step, proto, irq, h.irq());
    h.check(proto == PK_PROTO_WRDATA_EN, "%s: %s: PROTO 0x%x, expected bit 2 alone", test, step,
            proto);
    h.check((irq & PK_IRQ_PROTO) && h.irq(), "%s: %s: PROTO interrupt not raised (IRQ_STATUS "
            "0x%03x)", test, step, irq);
    apb.wr(PK_REG_PROTO, proto);
    apb.wr(PK_REG_IRQ_STATUS, irq);
    proto = apb.rd(PK_REG_PROTO);
    h.check(proto == 0 && !h.irq(), "%s: %s: PROTO 0x%x, irq %d after clearing", test, step,
            proto, h.irq());
  };

  clean_traffic(0x0000u, "first writes");

  // Write data alone
  ctrl.stray_wrdata(static_cast<int64_t>(h.now()) + 4, ctrl.random_burst());
  h.run(64);
  flagged("write data alone");
  clean_traffic(0x1000u, "writes after the stray data");

  // Write data two clocks behind the data of a WR, while the WR's CRC is due
  bool    armed    = true;
  int64_t wr_clock = -1;
  h.add_monitor([&] {
    if (!armed || !top.dfi_cmd_valid || top.dfi_cmd_op != kOpWr) return;
    armed    = false;
    wr_clock = static_cast<int64_t>(h.now());
    ctrl.stray_wrdata(wr_clock + ctrl.wrlat() + 2, ctrl.random_burst());
  });
  ctrl.write(0x2000u, ctrl.random_burst());
  ctrl.drain();
  h.run(ctrl.config().hazard + 8);
  h.check(wr_clock >= 0, "%s: no WR seen for the stray data behind it", test);
  ctrl.read(0x2000u);
  ctrl.drain();
  h.run(64);
  flagged("write data behind a WR");
  write_counts(0, "write data behind a WR");
  clean_traffic(0x3000u, "writes after the data behind a WR");

  // WR alone, far from the addresses read back. It goes out well clear of
  // the refresh gaps, so that it breaks no bus rule.
  auto clear_of_gaps = [&] {
    auto    refs = h.dram().refresh_clocks();
    int64_t last = refs.empty() ? -1000000 : refs.back();
    int64_t gone = static_cast<int64_t>(h.now()) - last;
    return !h.phyupd_req() && gone >= h.timing().trfc + 16 && gone < h.timing().trefi - 300;
  };
  if (!h.check(h.run_until(clear_of_gaps, 4 * static_cast<uint64_t>(h.timing().trefi)),
               "%s: no clock clear of the refresh gaps for the WR", test)) {
    return h.errors();
  }
  ctrl.raw_command(kOpWr, 0x8000u);
  h.run(256);
  flagged("WR without data");
  write_counts(1, "WR without data");
  apb.wr(PK_REG_CTRL, PK_CTRL_MON_CLEAR);
  h.run(8);
  write_counts(0, "after MON_CLEAR");
  clean_traffic(0x4000u, "writes after the WR without data");

  h.finish();
  return h.errors();
}

}  // namespace

// The tracker tests for single-line faults are listed with these
const std::vector<TestInfo>& reg_tests() {
  static const std::vector<TestInfo> list = [] {
    std::vector<TestInfo> all = {
        {"reg_reset", test_reg_reset, false},
        {"latency_reset", test_latency_reset, false},
        {"reg_access", test_reg_access, false},
        {"reg_term", test_reg_term, false},
        {"cmd_in_training", test_cmd_in_training, true},
        {"cmd_in_late_step", test_cmd_in_late_step, true},
        {"wrdata_rule", test_wrdata_rule, true, true},
    };
    const std::vector<TestInfo>& mut = mut_tests();
    all.insert(all.end(), mut.begin(), mut.end());
    return all;
  }();
  return list;
}

}  // namespace pk

// ============================================================================
// tests.cpp : top-level tests and their registry
// ============================================================================
#include "tests.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <map>
#include <set>

#include "Vpk_slice.h"
#include "ctrl.h"
#include "harness.h"
#include "pk_regs.h"
#include "tlm.h"

namespace pk {

namespace {

// ============================================================================
// Common steps
// ============================================================================
// Reset, timing, optional tracker off, and a restore at the analytic centres
void bring_up(Harness& h, bool tracking = false) {
  h.reset();
  h.program_timing();
  if (!tracking) h.disable_tracking();
  h.restore_analytic();
}

// Per-lane register values match the restore and drive the AFE ports
void check_live_settings(Harness& h) {
  Apb& apb = h.apb();
  for (int lane = 0; lane < kRxLanes; ++lane) {
    const LaneRestore& want    = h.restored()[lane];
    uint32_t           live_rx = apb.lane_rd(lane, PK_LN_LIVE_RX);
    h.check(live_rx == PK_LN_RX(want.read_phase, want.upper, want.lower),
            "lane %d LIVE_RX 0x%08x, restored phase %d thresholds %d/%d", lane, live_rx,
            want.read_phase, want.upper, want.lower);
    h.check(h.codes().rx_pi[lane] == (want.read_phase & 63) &&
                h.codes().upper[lane] == want.upper && h.codes().lower[lane] == want.lower,
            "lane %d AFE rx pi %d thresholds %d/%d, restored %d %d/%d", lane, h.codes().rx_pi[lane],
            h.codes().upper[lane], h.codes().lower[lane], want.read_phase & 63, want.upper,
            want.lower);
    if (lane < kTxLanes) {
      uint32_t live_tx = apb.lane_rd(lane, PK_LN_LIVE_TX);
      h.check(PK_LN_TX_PHASE(live_tx) == static_cast<uint32_t>(want.write_phase),
              "lane %d LIVE_TX 0x%08x, restored %d", lane, live_tx, want.write_phase);
      h.check(h.codes().tx_pi[lane] == (want.write_phase & 63), "lane %d AFE tx pi %d, restored %d",
              lane, h.codes().tx_pi[lane], want.write_phase & 63);
    }
  }
}

// Exact error counters all zero
void check_no_errors_counted(Harness& h) {
  Apb& apb = h.apb();
  for (uint16_t reg : {PK_REG_CRC_RD0, PK_REG_CRC_RD1, PK_REG_CRC_WR0, PK_REG_CRC_WR1}) {
    uint32_t value = apb.rd(reg);
    h.check(value == 0, "CRC counter 0x%03x reads %u, expected 0", reg, value);
  }
  for (int lane = 0; lane < kRxLanes; ++lane) {
    uint32_t value = apb.lane_rd(lane, PK_LN_ILLEGAL);
    h.check(value == 0, "lane %d ILLEGAL reads %u, expected 0", lane, value);
  }
}

// Live registers against the AFE ports, away from refresh gaps and windows
void check_live_matches_afe(Harness& h) {
  auto calm = [&] {
    auto    refs = h.dram().refresh_clocks();
    int64_t last = refs.empty() ? -1000000 : refs.back();
    return !h.phyupd_req() && static_cast<int64_t>(h.now()) - last >= h.timing().trfc + 8 &&
           static_cast<int64_t>(h.now()) - last < h.timing().trefi - 200;
  };
  if (!h.run_until(calm, 4 * static_cast<uint64_t>(h.timing().trefi))) {
    h.fail("live check: no quiet interval found");
    return;
  }
  for (int lane = 0; lane < kRxLanes; ++lane) {
    AfeCodes codes   = h.codes();
    uint32_t live_rx = h.apb().lane_rd(lane, PK_LN_LIVE_RX);
    h.check(PK_LN_RX_PHASE(live_rx) % 64 == codes.rx_pi[lane] &&
                PK_LN_RX_UPPER(live_rx) == codes.upper[lane] &&
                PK_LN_RX_LOWER(live_rx) == codes.lower[lane],
            "lane %d LIVE_RX 0x%08x, AFE drives pi %d thresholds %d/%d", lane, live_rx,
            codes.rx_pi[lane], codes.upper[lane], codes.lower[lane]);
    if (lane < kTxLanes) {
      uint32_t live_tx = h.apb().lane_rd(lane, PK_LN_LIVE_TX);
      h.check(PK_LN_TX_PHASE(live_tx) % 64 == h.codes().tx_pi[lane],
              "lane %d LIVE_TX 0x%08x, AFE drives tx pi %d", lane, live_tx, h.codes().tx_pi[lane]);
    }
  }
}

void report_traffic(Harness& h) {
  Controller& ctrl = h.ctrl();
  double      occupancy =
      ctrl.owned_clocks() ? double(ctrl.busy_clocks()) / double(ctrl.owned_clocks()) : 0.0;
  h.note("traffic: %llu RD, %llu WR, %llu REF, %llu reads checked, %llu unchecked, occupancy %.2f",
         static_cast<unsigned long long>(ctrl.reads()),
         static_cast<unsigned long long>(ctrl.writes()),
         static_cast<unsigned long long>(ctrl.refreshes()),
         static_cast<unsigned long long>(ctrl.reads_checked()),
         static_cast<unsigned long long>(ctrl.reads_unchecked()), occupancy);
  h.note("invariants: %llu bursts watched, %llu update requests, %llu swaps, %llu withdrawals",
         static_cast<unsigned long long>(h.invariant_bursts()),
         static_cast<unsigned long long>(h.update_requests()),
         static_cast<unsigned long long>(h.update_swaps()),
         static_cast<unsigned long long>(h.update_timeouts()));
}

// Writes then reads back a set of random bursts
void write_read_back(Harness& h, int count, uint32_t base = 0) {
  Controller& ctrl = h.ctrl();
  for (int i = 0; i < count; ++i)
    ctrl.write(base + 64u * static_cast<uint32_t>(i), ctrl.random_burst());
  h.run(ctrl.config().hazard + 8);
  for (int i = 0; i < count; ++i) ctrl.read(base + 64u * static_cast<uint32_t>(i));
  ctrl.drain();
}

// ============================================================================
// smoke
// ============================================================================
int test_smoke(const TestArgs& args) {
  Harness h(HarnessConfig::seeded(args.seed));
  h.reset();
  Apb& apb = h.apb();

  uint32_t id = apb.rd(PK_REG_ID);
  h.check(id == PK_ID_VALUE, "ID reads 0x%08x, expected 0x%08x", id, PK_ID_VALUE);
  struct Reset {
    uint16_t addr;
    uint32_t value;
  } resets[] = {{PK_REG_TRAIN_CFG, 0x000211FEu}, {PK_REG_STATUS, 0},
                {PK_REG_TIMING, 0x04042084u},    {PK_REG_REFRESH, 0x00A00400u},
                {PK_REG_PHYUPD, 0x04400100u},    {PK_REG_PHYUPD_TIME, 0x04000400u},
                {PK_REG_TERM, 0x0003FFFFu},      {PK_REG_SWEEP, 0x0180800Fu},
                {PK_REG_TRACK, 0x00402035u},     {PK_REG_MON_CFG, 0x0000010Au}};
  for (const auto& reg : resets) {
    uint32_t value = apb.rd(reg.addr);
    h.check(value == reg.value, "register 0x%03x resets to 0x%08x, expected 0x%08x", reg.addr,
            value, reg.value);
  }
  h.check(!h.init_complete(), "dfi_init_complete high before restore");

  h.program_timing();
  h.disable_tracking();
  h.restore_analytic();
  uint32_t status = apb.rd(PK_REG_STATUS);
  h.check(status & PK_STATUS_INIT_COMPLETE, "STATUS.INIT_COMPLETE clear after restore (0x%08x)",
          status);
  check_live_settings(h);

  write_read_back(h, 8);
  h.check(h.ctrl().reads_checked() == 8, "smoke: %llu of 8 reads checked",
          static_cast<unsigned long long>(h.ctrl().reads_checked()));
  check_no_errors_counted(h);
  h.finish();
  return h.errors();
}

// ============================================================================
// traffic
// ============================================================================
int test_traffic(const TestArgs& args) {
  // Slow drift at the tracking target's rates, so the tracker updates live
  // settings under traffic
  HarnessConfig config = HarnessConfig::seeded(args.seed);
  config.channel.drift = true;
  Harness h(config);
  bring_up(h, true);
  Controller& ctrl      = h.ctrl();
  ctrl.config().traffic = true;

  // Register overrides of a few lanes, each swapped in by a tracking window.
  // The tracker runs as well and may step a lane's shadow again before the
  // swap, so the new live value may differ from the override by one step.
  std::mt19937_64 rng(args.seed * 7919 + 11);
  int             overrides = 0;
  while (h.now() < 50000) {
    h.run(4096);
    std::map<int, std::array<int, 4>> written;  // lane -> phase, upper, lower, write
    for (int pick = 0; pick < 3; ++pick) {
      int      lane  = static_cast<int>(rng() % kRxLanes);
      int      step  = (rng() & 1) ? 1 : -1;
      uint32_t live  = h.apb().lane_rd(lane, PK_LN_LIVE_RX);
      int      phase = PK_LN_RX_PHASE(live) + step;
      int      upper = PK_LN_RX_UPPER(live) - step, lower = PK_LN_RX_LOWER(live) + step;
      int      write = -1;
      if (written.count(lane) ||
          !h.channel().rx_open(lane, phase, h.timing().rl, h.restored_gate(), upper, lower)) {
        continue;
      }
      h.apb().lane_wr(lane, PK_LN_SHADOW_RX, PK_LN_RX(phase, upper, lower));
      if (lane < kTxLanes) {
        write = PK_LN_TX_PHASE(h.apb().lane_rd(lane, PK_LN_LIVE_TX)) + step;
        if (h.channel().tx_open(lane, write)) {
          h.apb().lane_wr(lane, PK_LN_SHADOW_TX, static_cast<uint32_t>(write));
        } else {
          write = -1;
        }
      }
      written[lane] = {phase, upper, lower, write};
    }
    if (written.empty()) continue;
    uint64_t swaps = h.update_swaps();
    h.apb().wr(PK_REG_CTRL, PK_CTRL_UPDATE_REQ);
    if (!h.check(h.run_until([&] { return h.update_swaps() > swaps; }, 8000),
                 "traffic: override %d not swapped in", overrides)) {
      break;
    }
    ++overrides;

    // Live, previous and the AFE ports after the swap
    const AfeCodes before = h.before_swap();
    const AfeCodes after  = h.after_swap();
    for (const auto& entry : written) {
      int      lane    = entry.first;
      uint32_t live_rx = h.apb().lane_rd(lane, PK_LN_LIVE_RX);
      uint32_t prev_rx = h.apb().lane_rd(lane, PK_LN_PREV_RX);
      h.check(std::abs(static_cast<int>(PK_LN_RX_PHASE(live_rx)) - entry.second[0]) <= 1 &&
                  std::abs(static_cast<int>(PK_LN_RX_UPPER(live_rx)) - entry.second[1]) <= 1 &&
                  std::abs(static_cast<int>(PK_LN_RX_LOWER(live_rx)) - entry.second[2]) <= 1,
              "traffic: lane %d LIVE_RX 0x%08x after the swap, override %d %d/%d", lane, live_rx,
              entry.second[0], entry.second[1], entry.second[2]);
      h.check(PK_LN_RX_PHASE(live_rx) % 64 == after.rx_pi[lane] &&
                  PK_LN_RX_UPPER(live_rx) == after.upper[lane] &&
                  PK_LN_RX_LOWER(live_rx) == after.lower[lane],
              "traffic: lane %d LIVE_RX 0x%08x is not what the swap drove", lane, live_rx);
      h.check(PK_LN_RX_PHASE(prev_rx) % 64 == before.rx_pi[lane] &&
                  PK_LN_RX_UPPER(prev_rx) == before.upper[lane] &&
                  PK_LN_RX_LOWER(prev_rx) == before.lower[lane],
              "traffic: lane %d PREV_RX 0x%08x is not the live setting before the swap", lane,
              prev_rx);
      if (entry.second[3] >= 0) {
        uint32_t live_tx = h.apb().lane_rd(lane, PK_LN_LIVE_TX);
        h.check(std::abs(static_cast<int>(PK_LN_TX_PHASE(live_tx)) - entry.second[3]) <= 1,
                "traffic: lane %d LIVE_TX %u after the swap, override %d", lane,
                PK_LN_TX_PHASE(live_tx), entry.second[3]);
      }
    }
  }
  ctrl.drain();
  report_traffic(h);
  h.check(overrides >= 8, "traffic: only %d overrides swapped in", overrides);
  h.check(ctrl.reads_checked() > 10000, "traffic: only %llu reads checked",
          static_cast<unsigned long long>(ctrl.reads_checked()));
  double occupancy =
      double(ctrl.busy_clocks()) / double(std::max<uint64_t>(1, ctrl.owned_clocks()));
  h.check(occupancy > 0.6 && occupancy < 0.8, "traffic: occupancy %.2f, programmed 0.70",
          occupancy);
  for (const auto& window : ctrl.windows()) {
    if (!window.granted || window.type != 0) continue;
    h.check(window.blocked() >= 0 && window.blocked() <= 32,
            "traffic: window from clock %lld blocked traffic for %d clocks, at most 32",
            static_cast<long long>(window.rise), window.blocked());
  }
  h.note("traffic: %zu update windows, longest blocked %d clocks", ctrl.windows().size(),
         ctrl.max_blocked());
  check_no_errors_counted(h);
  check_live_matches_afe(h);

  // The controller keeps every rule and grants at once, so the slice must
  // flag no rule break, timeout, deadline or alarm
  uint32_t proto = h.apb().rd(PK_REG_PROTO);
  h.check(proto == 0, "traffic: PROTO 0x%x, the controller broke no rule", proto);
  uint32_t irq   = h.apb().rd(PK_REG_IRQ_STATUS);
  uint32_t wrong = PK_IRQ_UPD_TIMEOUT | PK_IRQ_UPD_DEADLINE | PK_IRQ_ALARM | PK_IRQ_ESCALATION;
  h.check((irq & wrong) == 0, "traffic: IRQ_STATUS 0x%x", irq);
  h.finish();
  return h.errors();
}

// ============================================================================
// Injection helpers
// ============================================================================
// Received symbols of one read burst after the injections planned for it
std::array<Symbols, kRxLanes> planned_symbols(const Burst& data, const PairPlan& plan) {
  std::array<Symbols, kRxLanes> rx = tlm::read_symbols(data);
  plan.apply(rx);
  return rx;
}

// Expected counters come from the monitor model fed with every planned error
struct ErrorTally {
  tlm::Monitor monitor;
  uint64_t     bursts_checked = 0;
  uint64_t     flagged        = 0;
};

std::array<uint32_t, kRxLanes> read_illegal(Harness& h) {
  std::array<uint32_t, kRxLanes> counts{};
  for (int lane = 0; lane < kRxLanes; ++lane) counts[lane] = h.apb().lane_rd(lane, PK_LN_ILLEGAL);
  return counts;
}

// Exact counters, windows and alarms against the monitor model. Every
// planned error lies well inside one window, so the windowed counts are
// exact as well.
void check_counts(Harness& h, const ErrorTally& tally, const std::array<uint32_t, kRxLanes>& before,
                  const char* test) {
  const tlm::Monitor& model = tally.monitor;
  for (int lane = 0; lane < kRxLanes; ++lane) {
    uint32_t value  = h.apb().lane_rd(lane, PK_LN_ILLEGAL);
    uint32_t window = h.apb().lane_rd(lane, PK_LN_WINDOW) & 0xFFFFu;
    h.check(value - before[lane] == model.illegal_count(lane),
            "%s: lane %d ILLEGAL counted %u, model %u", test, lane, value - before[lane],
            model.illegal_count(lane));
    h.check(window == model.lane_window(lane), "%s: lane %d WINDOW %u, model %u", test, lane,
            window, model.lane_window(lane));
  }
  const uint16_t rd[] = {PK_REG_CRC_RD0, PK_REG_CRC_RD1};
  const uint16_t wr[] = {PK_REG_CRC_WR0, PK_REG_CRC_WR1};
  for (int group = 0; group < kGroups; ++group) {
    uint32_t read_fails  = h.apb().rd(rd[group]);
    uint32_t write_fails = h.apb().rd(wr[group]);
    h.check(read_fails == model.crc_read(group), "%s: CRC_RD%d counted %u, model %u", test, group,
            read_fails, model.crc_read(group));
    h.check(write_fails == model.crc_write(group), "%s: CRC_WR%d counted %u, model %u", test, group,
            write_fails, model.crc_write(group));
  }
  uint32_t slice = h.apb().rd(PK_REG_SLICE_WINDOW) & 0xFFFFu;
  h.check(slice == model.slice_window(), "%s: SLICE_WINDOW %u, model %u", test, slice,
          model.slice_window());
  uint32_t alarms = h.apb().rd(PK_REG_ALARMS);
  h.check(alarms == model.alarms(), "%s: ALARMS 0x%05x, model 0x%05x", test, alarms,
          model.alarms());
  h.check(!model.retrain_wanted() || h.phyupd_req(), "%s: model wants a retrain", test);
}

// Read hook comparing a burst with its planned injections through the model
bool check_planned_read(Harness& h, const ReadReturn& ret, const PairPlan& plan, ErrorTally& tally,
                        const char* test) {
  if (!ret.known) return false;
  tlm::BurstDecode want  = tlm::decode_burst(planned_symbols(ret.expected, plan));
  uint64_t         clock = static_cast<uint64_t>(ret.clock);
  for (int lane = 0; lane < kRxLanes; ++lane)
    tally.monitor.illegal(lane, want.illegal[lane], clock);
  for (int group = 0; group < kGroups; ++group) {
    if (want.crc_fail[group]) tally.monitor.crc_read_fail(group, clock);
  }
  ++tally.bursts_checked;
  if (want.error) ++tally.flagged;
  for (int lane = 0; lane < kDqLanes; ++lane) {
    h.check(ret.data[lane] == want.data[lane],
            "%s: read of 0x%x lane %d data 0x%015llx, model 0x%015llx", test, ret.addr, lane,
            static_cast<unsigned long long>(ret.data[lane]),
            static_cast<unsigned long long>(want.data[lane]));
  }
  h.check(ret.err == want.error, "%s: read of 0x%x dfi_rddata_err %d, model %d", test, ret.addr,
          ret.err, want.error);
  return true;
}

// ============================================================================
// codec_exhaustive
// ============================================================================
int test_codec_exhaustive(const TestArgs& args) {
  Harness h(HarnessConfig::seeded(args.seed));
  bring_up(h);
  h.apb().wr(PK_REG_MON_CFG, PK_MON_CFG(10, 0));
  h.note("code table from %s", LineCode::shared().path().c_str());
  if (args.name.size() > 4 && args.name.compare(args.name.size() - 4, 4, "_alt") == 0) {
    // The second table must really be in use, in the model as in the RTL
    LineCode        house("rtl/include/pk_code.vh");
    const LineCode& used = LineCode::shared();
    bool differs = used.crc_width() != house.crc_width() || used.crc_poly() != house.crc_poly() ||
                   used.illegal_first() != house.illegal_first() ||
                   used.illegal_second() != house.illegal_second();
    for (int value = 0; value < 8; ++value) {
      differs = differs || used.pair_first(value) != house.pair_first(value) ||
                used.pair_second(value) != house.pair_second(value);
    }
    h.check(differs, "codec: the second code table is the house table");
  }
  Controller& ctrl = h.ctrl();
  Vpk_slice&  top  = h.dut();

  // TX words and write bursts as they pass the ports
  std::map<int64_t, std::array<Symbols, kTxLanes>> tx_words;
  std::map<int64_t, bool>                          tx_en;
  std::vector<std::pair<int64_t, Burst>>           bursts;
  h.add_monitor([&] {
    int64_t clock   = static_cast<int64_t>(h.now());
    tx_words[clock] = h.tx_symbols();
    tx_en[clock]    = h.tx_en();
    if (top.dfi_wrdata_en) {
      Burst data{};
      for (int lane = 0; lane < kDqLanes; ++lane) data[lane] = lane_word(&top.dfi_wrdata[0], lane);
      bursts.push_back({clock, data});
    }
  });

  // Every value in every pair position of every lane, then random bursts
  const int kPatterned = 8, kBursts = 16;
  for (int b = 0; b < kBursts; ++b) {
    Burst data = ctrl.random_burst();
    if (b < kPatterned) {
      for (int lane = 0; lane < kDqLanes; ++lane) {
        uint64_t word = 0;
        for (int pair = 0; pair < kPairs; ++pair) {
          word |= uint64_t((pair + lane + b) & 7) << (3 * pair);
        }
        data[lane] = word;
      }
    }
    ctrl.write(64u * static_cast<uint32_t>(b), data);
  }
  ctrl.drain();
  h.run(ctrl.config().hazard + 16);

  int tx_checked = 0;
  for (const auto& burst : bursts) {
    for (int lane = 0; lane < kDqLanes; ++lane) {
      int     delay = h.restored()[lane].write_phase >> 6;
      Symbols want  = tlm::encode_lane(burst.second[lane]);
      for (int j = 0; j < kSyms; ++j) {
        int64_t u  = 40 * (burst.first + 5) + delay + j;
        int64_t y  = u / 40;
        auto    it = tx_words.find(y);
        if (!h.check(it != tx_words.end(), "codec: TX word of clock %lld not seen",
                     static_cast<long long>(y))) {
          continue;
        }
        uint8_t seen = it->second[lane][u % 40];
        h.check(seen == want[j],
                "codec: TX lane %d symbol %d of the burst from clock %lld is %d, code gives %d",
                lane, j, static_cast<long long>(burst.first), seen, want[j]);
        h.check(tx_en[y], "codec: afe_tx_en low in clock %lld with a burst symbol",
                static_cast<long long>(y));
        ++tx_checked;
      }
    }
  }
  h.check(tx_checked == kBursts * kDqLanes * kSyms, "codec: %d TX symbols checked, expected %d",
          tx_checked, kBursts * kDqLanes * kSyms);

  // RX: all 16 two-symbol combinations in every pair position of every lane
  std::array<uint32_t, kRxLanes> before = read_illegal(h);
  std::map<uint32_t, PairPlan>   plans;
  for (int b = 0; b < kBursts; ++b) {
    PairPlan plan;
    for (int lane = 0; lane < kRxLanes; ++lane) {
      for (int pair = 0; pair < kPairs; ++pair) {
        int combo                = (pair + lane + b) & 15;
        plan.pairs[{lane, pair}] = {static_cast<uint8_t>(combo >> 2),
                                    static_cast<uint8_t>(combo & 3)};
      }
    }
    plans[64u * static_cast<uint32_t>(b)] = plan;
  }
  ErrorTally tally;
  tally.monitor.configure({10, false, 64, 256, h.out_of_reset()});
  h.add_monitor([&] {
    if (!top.dram_cmd_valid || top.dram_cmd_op != kOpRd) return;
    auto it = plans.find(top.dram_cmd_addr);
    if (it == plans.end()) return;
    h.inject_pairs(40 * (static_cast<int64_t>(h.now()) + h.timing().rl), it->second);
  });
  ctrl.read_hook = [&](const ReadReturn& ret) {
    auto it = plans.find(ret.addr);
    if (it == plans.end()) return false;
    return check_planned_read(h, ret, it->second, tally, "codec");
  };
  for (int b = 0; b < kBursts; ++b) ctrl.read(64u * static_cast<uint32_t>(b));
  ctrl.drain();
  h.check(tally.bursts_checked == kBursts, "codec: %llu of %d RX bursts checked",
          static_cast<unsigned long long>(tally.bursts_checked), kBursts);
  check_counts(h, tally, before, "codec");
  h.note("codec: %d TX symbols, %llu RX bursts, %llu flagged", tx_checked,
         static_cast<unsigned long long>(tally.bursts_checked),
         static_cast<unsigned long long>(tally.flagged));
  h.finish();
  return h.errors();
}

// ============================================================================
// align_positions
// ============================================================================
// Each configuration puts two lanes at every position of a nine-position
// chunk, by a common offset and per-lane skews within 4 UI of it.
int test_align_positions(const TestArgs& args) {
  HarnessConfig                          config = HarnessConfig::seeded(args.seed);
  Harness                                h(config);
  std::set<int>                          covered;
  std::mt19937_64                        rng(args.seed * 31 + 5);
  std::uniform_real_distribution<double> fraction(0.15, 0.85);

  struct Chunk {
    int first;       // first position of the chunk
    int gate_delta;  // gate = RL + 5 + gate_delta
  };
  std::vector<Chunk> chunks;
  for (int k = 0; k < 9; ++k) {
    int centre = 9 * k + 4;
    chunks.push_back({9 * k, centre < 20 ? 1 : (centre > 60 ? -1 : 0)});
  }
  // Word boundary with a common offset of a whole word, from both sides
  chunks.push_back({36, 1});
  chunks.push_back({36, -1});

  for (const Chunk& chunk : chunks) {
    int rl   = h.timing().rl;
    int gate = rl + 5 + chunk.gate_delta;
    int base = 40 * (rl - gate + 6);
    for (int lane = 0; lane < kRxLanes; ++lane) {
      int    position = chunk.first + lane % 9;
      double skew     = position + fraction(rng) - base - 0.5;
      h.channel().set_rx_skew(lane, skew);
    }
    h.reset();
    h.program_timing();
    h.disable_tracking();
    h.restore_analytic(gate);
    std::string line;
    for (int lane = 0; lane < kRxLanes; ++lane) {
      int position = h.restored()[lane].read_phase >> 6;
      covered.insert(position);
      line += " " + std::to_string(position);
    }
    h.note("align: gate %d, positions%s", gate, line.c_str());
    uint64_t checked = h.ctrl().reads_checked();
    write_read_back(h, 48, 0x100000u * static_cast<uint32_t>(chunk.first + 1));
    h.check(h.ctrl().reads_checked() - checked == 48, "align: %llu of 48 reads checked at gate %d",
            static_cast<unsigned long long>(h.ctrl().reads_checked() - checked), gate);
  }
  for (int position = 0; position <= 80; ++position) {
    h.check(covered.count(position) != 0, "align: position %d never used", position);
  }
  h.finish();
  return h.errors();
}

// ============================================================================
// errors_exact
// ============================================================================
int test_errors_exact(const TestArgs& args) {
  Harness h(HarnessConfig::seeded(args.seed));
  bring_up(h);
  h.apb().wr(PK_REG_MON_CFG, PK_MON_CFG(12, 0));
  Controller&     ctrl = h.ctrl();
  Vpk_slice&      top  = h.dut();
  std::mt19937_64 rng(args.seed * 977 + 3);
  const LineCode& code = LineCode::shared();

  const int kAddresses = 64;
  for (int i = 0; i < kAddresses; ++i)
    ctrl.write(64u * static_cast<uint32_t>(i), ctrl.random_burst());
  ctrl.drain();
  h.run(ctrl.config().hazard + 16);
  h.apb().wr(PK_REG_CTRL, PK_CTRL_MON_CLEAR);
  check_no_errors_counted(h);

  // Read injections: illegal pairs, bubbles and EDC changes
  std::array<uint32_t, kRxLanes> before{};
  std::map<uint32_t, PairPlan>   plans;
  for (int i = 0; i < kAddresses; ++i) {
    PairPlan plan;
    int      count = static_cast<int>(rng() % 4);
    for (int n = 0; n < count; ++n) {
      int kind = static_cast<int>(rng() % 4);
      int lane =
          kind < 2 ? static_cast<int>(rng() % kDqLanes) : kDqLanes + static_cast<int>(rng() % 2);
      int     pair  = static_cast<int>(rng() % kPairs);
      uint8_t first = code.illegal_first(), second = code.illegal_second();
      if (kind == 1) {
        first  = kSymBubble;
        second = static_cast<uint8_t>(rng() & 3);
      } else if (kind == 2) {
        // EDC pair replaced by another legal pair, decided once the data is known
        first  = 0xFF;
        second = static_cast<uint8_t>(1 + rng() % 7);
      }
      plan.pairs[{lane, pair}] = {first, second};
    }
    plans[64u * static_cast<uint32_t>(i)] = plan;
  }
  // Resolve the legal EDC replacements against the stored data
  for (auto& entry : plans) {
    std::array<Symbols, kRxLanes> clean = tlm::read_symbols(ctrl.memory(entry.first));
    for (auto& pair : entry.second.pairs) {
      if (pair.second.first != 0xFF) continue;
      int lane = pair.first.first, index = pair.first.second;
      int value   = code.pair_value(clean[lane][2 * index], clean[lane][2 * index + 1]);
      int other   = (value + pair.second.second) & 7;
      pair.second = {code.pair_first(other), code.pair_second(other)};
    }
  }

  ErrorTally tally;
  tally.monitor.configure({12, false, 64, 256, h.out_of_reset()});
  h.add_monitor([&] {
    if (!top.dram_cmd_valid || top.dram_cmd_op != kOpRd) return;
    auto it = plans.find(top.dram_cmd_addr);
    if (it != plans.end())
      h.inject_pairs(40 * (static_cast<int64_t>(h.now()) + h.timing().rl), it->second);
  });
  ctrl.read_hook = [&](const ReadReturn& ret) {
    auto it = plans.find(ret.addr);
    if (it == plans.end()) return false;
    return check_planned_read(h, ret, it->second, tally, "errors");
  };
  for (int round = 0; round < 2; ++round) {
    for (int i = 0; i < kAddresses; ++i) ctrl.read(64u * static_cast<uint32_t>(i));
  }
  ctrl.drain();

  // Write CRC: the returned EDC word corrupted on one lane of some writes
  std::map<uint32_t, int>   corrupt;  // address -> EDC lane, 0 for none
  std::map<uint32_t, Burst> sent;
  for (int i = 0; i < 32; ++i) {
    uint32_t addr = 0x10000u + 64u * static_cast<uint32_t>(i);
    corrupt[addr] = (rng() % 3 == 0) ? 0 : kDqLanes + static_cast<int>(rng() % 2);
    sent[addr]    = ctrl.random_burst();
  }
  h.add_monitor([&] {
    if (!top.dram_cmd_valid || top.dram_cmd_op != kOpWr) return;
    auto it = corrupt.find(top.dram_cmd_addr);
    if (it == corrupt.end() || it->second == 0) return;
    int      lane  = it->second;
    int      group = lane - kDqLanes;
    int      pair  = static_cast<int>(rng() % kPairs);
    Symbols  edc   = tlm::encode_lane(code.edc_word(&sent[it->first][kGroupDq * group]));
    int      value = code.pair_value(edc[2 * pair], edc[2 * pair + 1]);
    int      other = (value + 1 + static_cast<int>(rng() % 7)) & 7;
    PairPlan plan;
    plan.pairs[{lane, pair}] = {code.pair_first(other), code.pair_second(other)};
    int64_t ui = 40 * (static_cast<int64_t>(h.now()) + h.timing().wl + h.timing().wcrcl);
    h.inject_pairs(ui, plan);
    tally.monitor.crc_write_fail(group, h.now());
  });
  for (const auto& entry : sent) ctrl.write(entry.first, entry.second);
  ctrl.drain();
  h.run(64);

  check_counts(h, tally, before, "errors");
  h.note("errors: %llu bursts, %llu flagged, CRC_RD %u/%u, CRC_WR %u/%u",
         static_cast<unsigned long long>(tally.bursts_checked),
         static_cast<unsigned long long>(tally.flagged), tally.monitor.crc_read(0),
         tally.monitor.crc_read(1), tally.monitor.crc_write(0), tally.monitor.crc_write(1));

  // MON_CLEAR empties every exact counter
  h.apb().wr(PK_REG_CTRL, PK_CTRL_MON_CLEAR);
  tally.monitor.clear_counters();
  h.run(4);
  check_no_errors_counted(h);
  h.finish();
  return h.errors();
}

// ============================================================================
// reset_mid_traffic
// ============================================================================
int test_reset_mid_traffic(const TestArgs& args) {
  Harness h(HarnessConfig::seeded(args.seed));
  bring_up(h);
  Controller& ctrl      = h.ctrl();
  ctrl.config().traffic = true;
  h.run(3000 + args.seed % 97);
  uint64_t checked = ctrl.reads_checked();
  h.check(checked > 500, "reset: only %llu reads checked before the reset",
          static_cast<unsigned long long>(checked));

  // Reset in mid-traffic, released with a DFI command and an APB access in
  // the first clock out of reset
  ctrl.config().traffic = false;
  h.set_reset(true);
  ctrl.on_reset();
  h.run(3);
  h.set_reset(false);
  h.run(2);
  uint32_t addr = 0;
  for (uint32_t a = 0; a < 64u * 256u; a += 64u) {
    if (ctrl.written(a)) {
      addr = a;
      break;
    }
  }
  int64_t first = static_cast<int64_t>(h.now());
  ctrl.raw_command(kOpRd, addr);
  bool     error = false;
  uint32_t id    = h.apb().read(PK_REG_ID, &error);
  h.check(!error && id == PK_ID_VALUE, "reset: first APB read after reset gave 0x%08x, error %d",
          id, error);
  h.run(12);

  // CMD_DELAY is back at its reset value of 4
  bool passed = false;
  for (const DramCommand& command : h.dram().commands()) {
    if (command.clock == first + 5 && command.op == kOpRd && command.addr == addr) passed = true;
  }
  h.check(passed, "reset: RD of the first clock after reset not on the DRAM port 5 clocks later");
  uint32_t proto = h.apb().rd(PK_REG_PROTO);
  h.check(proto & PK_PROTO_CMD_OWNED, "reset: PROTO 0x%x, bit 0 not set by the early command",
          proto);
  h.check(!h.init_complete(), "reset: dfi_init_complete high after reset");

  // Bring-up again, then data written before the reset reads back
  h.apb().wr(PK_REG_PROTO, proto);
  h.program_timing();
  h.disable_tracking();
  h.restore_analytic();
  uint64_t before = ctrl.reads_checked();
  for (uint32_t a = 0; a < 64u * 64u; a += 64u) {
    if (ctrl.written(a)) ctrl.read(a);
  }
  ctrl.drain();
  ctrl.config().traffic = true;
  h.run(4000);
  ctrl.drain();
  h.check(ctrl.reads_checked() - before > 500, "reset: only %llu reads checked after the reset",
          static_cast<unsigned long long>(ctrl.reads_checked() - before));
  report_traffic(h);
  h.finish();
  return h.errors();
}

// ============================================================================
// random_init
// ============================================================================
int test_random_init(const TestArgs& args) {
  Harness h(HarnessConfig::seeded(args.seed));
  h.reset();
  uint32_t id = h.apb().rd(PK_REG_ID);
  h.check(id == PK_ID_VALUE, "random_init: ID 0x%08x", id);
  uint32_t status = h.apb().rd(PK_REG_STATUS);
  h.check(status == 0, "random_init: STATUS 0x%08x out of reset", status);
  h.program_timing();
  h.disable_tracking();
  h.restore_analytic();
  check_live_settings(h);
  h.ctrl().config().traffic = true;
  h.run(10000);
  h.ctrl().drain();
  report_traffic(h);
  check_no_errors_counted(h);
  h.finish();
  return h.errors();
}

// ============================================================================
// min_wrlat
// ============================================================================
int test_min_wrlat(const TestArgs& args) {
  Harness h(HarnessConfig::seeded(args.seed));
  for (int delay = 1; delay <= 8; ++delay) {
    SliceTiming& timing = h.timing();
    timing.cmd_delay    = delay;
    timing.wl           = std::max(1, 5 - delay);
    h.reset();
    h.program_timing();
    h.disable_tracking();
    h.restore_analytic();
    h.note("min_wrlat: CMD_DELAY %d, WL %d, tWRLAT %d, tRDLAT %d", delay, timing.wl,
           h.ctrl().wrlat(), h.ctrl().rdlat());
    uint64_t checked          = h.ctrl().reads_checked();
    h.ctrl().config().traffic = true;
    h.run(3000);
    h.ctrl().drain();
    h.ctrl().config().traffic = false;
    h.check(h.ctrl().reads_checked() - checked > 300,
            "min_wrlat: only %llu reads checked at CMD_DELAY %d",
            static_cast<unsigned long long>(h.ctrl().reads_checked() - checked), delay);
    check_no_errors_counted(h);
  }
  h.finish();
  return h.errors();
}

// ============================================================================
// edc_busy
// ============================================================================
// A tracking window granted one clock after a WR swaps new EDC settings in
// only after the WR's CRC word has been compared.
int test_edc_busy(const TestArgs& args) {
  Harness h(HarnessConfig::seeded(args.seed));
  bring_up(h);
  Apb&        apb  = h.apb();
  Controller& ctrl = h.ctrl();
  apb.wr(PK_REG_PHYUPD_TIME, PK_PHYUPD_TIME(256, 64));
  ctrl.config().traffic    = true;
  ctrl.config().read_share = 0.3;
  ctrl.config().grant      = Grant::AfterWrite;
  h.run(500);

  const int kUpdates = 6;
  for (int update = 0; update < kUpdates; ++update) {
    // New settings on both EDC lanes and two DQ lanes, inside the open eye
    AfeCodes expect = h.codes();
    for (int lane : {16, 17, update % 16, (update + 5) % 16}) {
      uint32_t live  = apb.lane_rd(lane, PK_LN_LIVE_RX);
      int      phase = PK_LN_RX_PHASE(live);
      int      step  = (update & 1) ? -2 : 2;
      int      upper = PK_LN_RX_UPPER(live), lower = PK_LN_RX_LOWER(live);
      if (h.channel().rx_open(lane, phase + step, h.timing().rl, h.restored_gate(), upper + 1,
                              lower - 1)) {
        phase += step;
        upper += 1;
        lower -= 1;
      }
      apb.lane_wr(lane, PK_LN_SHADOW_RX, PK_LN_RX(phase, upper, lower));
      expect.rx_pi[lane] = static_cast<uint8_t>(phase & 63);
      expect.upper[lane] = static_cast<uint8_t>(upper);
      expect.lower[lane] = static_cast<uint8_t>(lower);
    }
    h.check(!expect.rx_equal(h.codes(), 16) && !expect.rx_equal(h.codes(), 17),
            "edc_busy: no new setting found inside the EDC eyes for update %d", update);
    h.expect_swap(expect);
    uint64_t swaps = h.update_swaps();
    apb.wr(PK_REG_CTRL, PK_CTRL_UPDATE_REQ);
    if (!h.run_until([&] { return h.update_swaps() > swaps && !h.phyupd_req(); }, 20000)) {
      h.fail("edc_busy: update %d not granted and swapped within 20000 clocks", update);
      break;
    }
    h.check(h.codes() == expect || !h.swap_expected(), "edc_busy: codes after update %d", update);
    h.run(300);
  }
  ctrl.drain();

  int windows = 0;
  for (const auto& window : ctrl.windows()) {
    if (!window.granted || window.type != 0) continue;
    ++windows;
    h.note(
        "edc_busy: window req %lld ack %lld fall %lld, last command %lld, first %lld, blocked %d",
        static_cast<long long>(window.rise), static_cast<long long>(window.ack),
        static_cast<long long>(window.fall), static_cast<long long>(window.last_cmd),
        static_cast<long long>(window.first_cmd), window.blocked());
    h.check(window.blocked() >= 0 && window.blocked() <= 32,
            "edc_busy: %d clocks of blocked traffic, at most 32", window.blocked());
  }
  h.check(windows >= kUpdates, "edc_busy: %d granted tracking windows, expected %d", windows,
          kUpdates);
  report_traffic(h);
  check_no_errors_counted(h);
  h.finish();
  return h.errors();
}

// ============================================================================
// Training
// ============================================================================
constexpr uint64_t kTrainLimit = 400000;

bool train(Harness& h, const char* test, uint64_t* clocks = nullptr) {
  return h.train(test, kTrainLimit + 100000, kTrainLimit + 20000, clocks);
}

// Every lane against the channel's analytic centres, figures printed. Tests
// aimed at other behaviour check thresholds against a looser bound.
constexpr double kSanityCodes = 4.0;

void check_accuracy(Harness& h, uint32_t skip_lanes, const char* test,
                    double codes = kTargetCodes) {
  Apb&     apb       = h.apb();
  uint32_t pass      = apb.rd(PK_REG_LANE_PASS);
  int      min_width = static_cast<int>((apb.rd(PK_REG_SWEEP) >> 12) & 0xFF);
  h.note("%s: gate %d, LANE_PASS 0x%05x, LANE_DEAD 0x%05x", test, h.restored_gate(), pass,
         apb.rd(PK_REG_LANE_DEAD));
  h.note("%s: lane  read phase (centre)   upper (centre)  lower (centre)  write phase (centre)",
         test);
  auto lane_figures = [&](int lane, const TrainedError& error) {
    const auto& live    = error.live[lane];
    const auto& centre  = error.centre[lane];
    int         phase   = live[kReadPhase];
    double      c_phase = centre[kReadPhase];
    h.note("%s: %4d  %5d (%7.1f)  %5d (%6.1f)  %5d (%6.1f)  %5d (%7.1f)", test, lane, phase,
           c_phase, live[kUpperCode], centre[kUpperCode], live[kLowerCode], centre[kLowerCode],
           live[kWritePhase], centre[kWritePhase]);
    if ((skip_lanes >> lane) & 1u) return;
    h.check((pass >> lane) & 1u, "%s: lane %d not in LANE_PASS", test, lane);

    // Reported edges and the centre chosen between them
    uint32_t edge = apb.lane_rd(lane, PK_LN_EDGE_RX);
    int first = static_cast<int>(edge & 0x1FFF), last = static_cast<int>((edge >> 16) & 0x1FFF);
    uint32_t       thr_edge = apb.lane_rd(lane, PK_LN_EDGE_THR);
    uint32_t       tx_edge  = lane < kTxLanes ? apb.lane_rd(lane, PK_LN_EDGE_TX) : 0;
    const LaneEye& eye      = h.channel().rx_eye(lane);
    h.note(
        "%s: %4d  edges rx %d..%d (eye %.1f..%.1f), upper %u..%u (%.1f..%.1f), lower %u..%u "
        "(%.1f..%.1f), tx %u..%u",
        test, lane, first, last, c_phase + 64.0 * (eye.left_ui - eye.centre_ui),
        c_phase + 64.0 * (eye.right_ui - eye.centre_ui), thr_edge & 0x7F, (thr_edge >> 8) & 0x7F,
        eye.upper_low, eye.upper_high, (thr_edge >> 16) & 0x7F, (thr_edge >> 24) & 0x7F,
        eye.lower_low, eye.lower_high, tx_edge & 0x3FF, (tx_edge >> 16) & 0x3FF);
    std::vector<bool>  run(static_cast<size_t>(std::max(0, last - first + 1)), true);
    tlm::SweepDecision decision = tlm::decide(run, first, min_width);
    h.check(decision.pass && phase >= decision.centre_lo - 1 && phase <= decision.centre_hi + 1,
            "%s: lane %d read phase %d not the centre of its reported run %d..%d", test, lane,
            phase, first, last);
  };
  h.check_trained(test, ((1u << kRxLanes) - 1) & ~skip_lanes, kTargetSteps, codes, lane_figures);
}

void traffic_after_training(Harness& h, uint64_t clocks) {
  Controller& ctrl      = h.ctrl();
  uint64_t    checked   = ctrl.reads_checked();
  ctrl.config().traffic = true;
  h.run(clocks);
  ctrl.drain();
  ctrl.config().traffic = false;
  h.check(ctrl.reads_checked() - checked > clocks / 10,
          "training: only %llu reads checked after training",
          static_cast<unsigned long long>(ctrl.reads_checked() - checked));
}

int test_train_accuracy(const TestArgs& args) {
  Harness h(HarnessConfig::seeded(args.seed));
  h.reset();
  h.program_timing();
  h.disable_tracking();
  uint64_t clocks = 0;
  bool     done   = train(h, "train_accuracy", &clocks);
  h.note("train_accuracy: training took %llu clocks, TRAIN_CLOCKS %u",
         static_cast<unsigned long long>(clocks), h.apb().rd(PK_REG_TRAIN_CLOCKS));
  if (!done) return h.errors();
  h.check(clocks <= kTrainLimit, "train_accuracy: training took %llu clocks",
          static_cast<unsigned long long>(clocks));
  check_accuracy(h, 0, "train_accuracy");
  traffic_after_training(h, 5000);
  h.finish();
  return h.errors();
}

int test_dead_lane(const TestArgs& args) {
  Harness h(HarnessConfig::seeded(args.seed));
  int     dead = static_cast<int>(args.seed % kDqLanes);
  h.channel().set_closed(dead, true);
  h.reset();
  h.program_timing();
  h.disable_tracking();
  h.apb().wr(PK_REG_IRQ_ENABLE, PK_IRQ_DEAD_LANE | PK_IRQ_TRAIN_DONE);
  if (!train(h, "dead_lane")) return h.errors();
  uint32_t dead_mask = h.apb().rd(PK_REG_LANE_DEAD);
  uint32_t stat      = h.apb().lane_rd(dead, PK_LN_LANE_STAT);
  uint32_t irq       = h.apb().rd(PK_REG_IRQ_STATUS);
  h.note("dead_lane: lane %d, LANE_DEAD 0x%05x, LANE_STAT 0x%x (failing step %u), IRQ_STATUS 0x%x",
         dead, dead_mask, stat, PK_LN_STAT_STEP(stat), irq);
  // Every attempt fails on the closed lane alone
  int      retries = static_cast<int>((h.apb().rd(PK_REG_TRAIN_CFG) >> PK_TRAIN_RETRIES_LSB) & 0xF);
  uint32_t lanes   = (1u << kRxLanes) - 1;
  std::vector<uint32_t> attempts(static_cast<size_t>(retries + 1), lanes & ~(1u << dead));
  tlm::StepOutcome      outcome   = tlm::step_outcome(attempts, lanes, retries);
  uint32_t              pass_mask = h.apb().rd(PK_REG_LANE_PASS);
  h.check(dead_mask == outcome.dead_mask, "dead_lane: LANE_DEAD 0x%05x, model 0x%05x", dead_mask,
          outcome.dead_mask);
  h.check(pass_mask == outcome.pass_mask, "dead_lane: LANE_PASS 0x%05x, model 0x%05x", pass_mask,
          outcome.pass_mask);
  h.check((stat & PK_LN_STAT_DEAD) && !(stat & PK_LN_STAT_PASS), "dead_lane: LANE_STAT 0x%x", stat);
  h.check(PK_LN_STAT_STEP(stat) >= 3 && PK_LN_STAT_STEP(stat) <= 7,
          "dead_lane: failing step %u outside the receive and write steps", PK_LN_STAT_STEP(stat));
  h.check(irq & PK_IRQ_DEAD_LANE, "dead_lane: DEAD_LANE interrupt not raised");
  h.check(h.irq(), "dead_lane: irq low with DEAD_LANE enabled");
  check_accuracy(h, 1u << dead, "dead_lane", kSanityCodes);

  // Traffic on the other lanes, the dead lane and its flags masked
  Controller& ctrl = h.ctrl();
  uint64_t    good = 0;
  ctrl.read_hook   = [&](const ReadReturn& ret) {
    if (!ret.known || !ret.eye_open) return true;
    for (int lane = 0; lane < kDqLanes; ++lane) {
      if (lane == dead) continue;
      h.check(ret.data[lane] == ret.expected[lane],
                "dead_lane: lane %d read 0x%015llx, written 0x%015llx", lane,
                static_cast<unsigned long long>(ret.data[lane]),
                static_cast<unsigned long long>(ret.expected[lane]));
    }
    ++good;
    return true;
  };
  h.set_eye_mask(1u << dead);
  ctrl.config().traffic = true;
  h.run(5000);
  ctrl.drain();
  h.check(good > 500, "dead_lane: only %llu reads checked", static_cast<unsigned long long>(good));
  h.finish();
  return h.errors();
}

int test_train_restart(const TestArgs& args) {
  Harness h(HarnessConfig::seeded(args.seed));
  h.reset();
  h.program_timing();
  h.disable_tracking();
  if (!train(h, "train_restart")) return h.errors();
  Apb&        apb  = h.apb();
  Controller& ctrl = h.ctrl();
  uint32_t    cfg  = apb.rd(PK_REG_TRAIN_CFG);

  for (int step = 1; step <= tlm::kSteps; ++step) {
    // Data written before the retrain must read back after it
    for (int i = 0; i < 16; ++i)
      ctrl.write(0x40000u * static_cast<uint32_t>(step) + 64u * i, ctrl.random_burst());
    ctrl.drain();
    apb.wr(PK_REG_TRAIN_CFG, (cfg & ~(0xFu << PK_TRAIN_RESTART_LSB)) |
                                 (static_cast<uint32_t>(step) << PK_TRAIN_RESTART_LSB));
    apb.wr(PK_REG_IRQ_STATUS, 0xFFFFFFFFu);
    uint64_t start = h.now();
    apb.wr(PK_REG_CTRL, PK_CTRL_TRAIN_START);

    // Steps seen in STATUS while the retrain runs
    std::vector<int> seen;
    bool             requested = h.run_until([&] { return h.phyupd_req(); }, 5000);
    h.check(requested && h.phyupd_type() == 1, "train_restart: no retrain request for step %d",
            step);
    bool done = false;
    while (h.now() - start < 420000) {
      uint32_t status = apb.rd(PK_REG_STATUS);
      int      now    = static_cast<int>((status >> PK_STATUS_STEP_LSB) & 0xF);
      if ((status & PK_STATUS_TRAINING) && now != 0 && (seen.empty() || seen.back() != now)) {
        seen.push_back(now);
      }
      if (!h.phyupd_req() && !(status & PK_STATUS_TRAINING)) {
        done = true;
        break;
      }
    }
    std::vector<int> expected = tlm::steps_run(cfg >> 0, step);
    std::string      line;
    for (int s : seen) line += " " + std::to_string(s);
    h.note("train_restart: from step %d, %llu clocks, steps seen%s", step,
           static_cast<unsigned long long>(h.now() - start), line.c_str());
    h.check(done, "train_restart: retrain from step %d not finished", step);
    for (int s : seen) {
      h.check(std::find(expected.begin(), expected.end(), s) != expected.end(),
              "train_restart: step %d ran in a restart from step %d", s, step);
    }
    for (size_t i = 1; i < seen.size(); ++i) {
      h.check(seen[i] > seen[i - 1], "train_restart: steps out of order in a restart from %d",
              step);
    }
    h.check(apb.rd(PK_REG_IRQ_STATUS) & PK_IRQ_TRAIN_DONE,
            "train_restart: no TRAIN_DONE after step %d", step);
    h.read_latency();
    for (int i = 0; i < 16; ++i) ctrl.read(0x40000u * static_cast<uint32_t>(step) + 64u * i);
    ctrl.drain();
    check_accuracy(h, 0, "train_restart", kSanityCodes);
  }
  h.finish();
  return h.errors();
}

int test_refresh_during_training(const TestArgs& args) {
  Harness h(HarnessConfig::seeded(args.seed));
  h.reset();
  h.program_timing();
  h.disable_tracking();
  if (!train(h, "refresh")) return h.errors();

  // REF spacing on the DRAM port while the slice owned the bus
  auto check_spacing = [&](int64_t from, int64_t to, const char* phase) {
    std::vector<int64_t> refs;
    for (int64_t clock : h.dram().refresh_clocks()) {
      if (clock >= from && clock <= to) refs.push_back(clock);
    }
    int64_t worst = 0;
    for (size_t i = 1; i < refs.size(); ++i) worst = std::max(worst, refs[i] - refs[i - 1]);
    h.note("refresh: %s, %zu REF, largest interval %lld", phase, refs.size(),
           static_cast<long long>(worst));
    h.check(refs.size() >= 2, "refresh: %s issued %zu REF", phase, refs.size());
    h.check(worst <= h.timing().trefi, "refresh: %s REF interval %lld above tREFI %d", phase,
            static_cast<long long>(worst), h.timing().trefi);
    if (!refs.empty()) {
      h.check(to - refs.back() >= h.timing().trfc - h.timing().dfi_to_dram(),
              "refresh: bus handed back %lld clocks after the last slice REF, tRFC %d",
              static_cast<long long>(to - refs.back()), h.timing().trfc);
    }
  };
  check_spacing(0, static_cast<int64_t>(h.now()), "initial training");

  // Data written before a retrain under traffic reads back after it
  Controller& ctrl = h.ctrl();
  for (int i = 0; i < 64; ++i) ctrl.write(0x80000u + 64u * i, ctrl.random_burst());
  ctrl.config().traffic = true;
  h.run(2000);
  int64_t start = static_cast<int64_t>(h.now());
  h.apb().wr(PK_REG_CTRL, PK_CTRL_TRAIN_START);
  bool requested = h.run_until([&] { return h.phyupd_req(); }, 5000);
  h.check(requested && h.phyupd_type() == 1, "refresh: no retrain request");
  bool done = h.run_until([&] { return !h.phyupd_req(); }, 420000);
  h.check(done, "refresh: retrain not finished");
  check_spacing(start, static_cast<int64_t>(h.now()), "retrain");
  ctrl.config().traffic = false;
  ctrl.drain();
  h.read_latency();
  uint64_t before = ctrl.reads_checked();
  for (int i = 0; i < 64; ++i) ctrl.read(0x80000u + 64u * i);
  ctrl.drain();
  h.check(ctrl.reads_checked() - before == 64,
          "refresh: %llu of 64 reads after the retrain checked",
          static_cast<unsigned long long>(ctrl.reads_checked() - before));
  h.finish();
  return h.errors();
}

int test_write_wrap(const TestArgs& args) {
  Harness         h(HarnessConfig::seeded(args.seed));
  std::mt19937_64 rng(args.seed * 131 + 17);

  // Write eye centres within a few steps of a TX PI wrap on every other lane
  for (int lane = 0; lane < kTxLanes; lane += 2) {
    int    offset = static_cast<int>(rng() % 11) - 5;  // -5..5 steps around the wrap
    double centre = 64.0 * (6 + static_cast<int>(rng() % 4)) + offset;
    h.channel().set_tx_skew(lane, 8.0 - centre / 64.0);
  }
  h.reset();
  h.program_timing();
  h.disable_tracking();
  if (!train(h, "write_wrap")) return h.errors();
  for (int lane = 0; lane < kTxLanes; lane += 2) {
    h.note("write_wrap: lane %d write eye centre %.1f (PI %d)", lane,
           h.channel().write_phase_centre(lane),
           static_cast<int>(std::lround(h.channel().write_phase_centre(lane))) & 63);
  }
  check_accuracy(h, 0, "write_wrap", kSanityCodes);
  traffic_after_training(h, 5000);
  h.finish();
  return h.errors();
}

// ============================================================================
// Registry
// ============================================================================
const std::vector<TestInfo> registry = {
    {"smoke", test_smoke, false},
    {"codec_exhaustive", test_codec_exhaustive, false},
    {"codec_exhaustive_alt", test_codec_exhaustive, false},
    {"align_positions", test_align_positions, false},
    {"traffic", test_traffic, false},
    {"errors_exact", test_errors_exact, false},
    {"reset_mid_traffic", test_reset_mid_traffic, true},
    {"random_init", test_random_init, false},
    {"min_wrlat", test_min_wrlat, false},
    {"edc_busy", test_edc_busy, false},
    {"train_accuracy", test_train_accuracy, false},
    {"dead_lane", test_dead_lane, false},
    {"train_restart", test_train_restart, false},
    {"refresh_during_training", test_refresh_during_training, false},
    {"write_wrap", test_write_wrap, false},
};

}  // namespace

// Every test: the list above and the update, retrain and monitor tests
const std::vector<TestInfo>& tests() {
  static const std::vector<TestInfo> all = [] {
    std::vector<TestInfo> list = registry;
    const std::vector<TestInfo>& upd = upd_tests();
    list.insert(list.end(), upd.begin(), upd.end());
    const std::vector<TestInfo>& trk = trk_tests();
    list.insert(list.end(), trk.begin(), trk.end());
    const std::vector<TestInfo>& eye = eye_tests();
    list.insert(list.end(), eye.begin(), eye.end());
    const std::vector<TestInfo>& reg = reg_tests();
    list.insert(list.end(), reg.begin(), reg.end());
    const std::vector<TestInfo>& cov = cov_tests();
    list.insert(list.end(), cov.begin(), cov.end());
    return list;
  }();
  return all;
}

const TestInfo* find_test(const std::string& name) {
  for (const auto& test : tests()) {
    if (name == test.name) return &test;
  }
  return nullptr;
}

namespace {
bool soak_read = false;
}  // namespace

int64_t soak_length(const TestArgs& args, int64_t full) {
  soak_read = true;
  return args.soak > 0 ? args.soak : full;
}

bool soak_length_read() { return soak_read; }

int run_test(const TestInfo& test, const TestArgs& args) {
  try {
    return test.function(args);
  } catch (const TestAbort& abort) {
    std::printf("ABORT %s: %s\n", test.name, abort.what());
    return 1;
  } catch (const std::exception& error) {
    std::printf("ABORT %s: %s\n", test.name, error.what());
    return 1;
  }
}

}  // namespace pk

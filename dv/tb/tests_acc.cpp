// ============================================================================
// tests_acc.cpp : training accuracy on noisy linear-edge channels
// ============================================================================
#include <algorithm>
#include <array>
#include <cmath>
#include <cstdio>

#include "harness.h"
#include "pk_regs.h"
#include "tests.h"

namespace pk {

namespace {

// ============================================================================
// Channel kind
// ============================================================================
constexpr double   kNoiseLevels[]   = {1.5, 1.7, 1.85, 1.98, 2.2, 2.4, 2.6, 2.8};
constexpr int      kNoiseCount      = sizeof(kNoiseLevels) / sizeof(kNoiseLevels[0]);
constexpr uint32_t kVictims         = 0x31E4Bu;
constexpr uint64_t kChannelSeedBase = 0x4E01500000ull;
constexpr uint64_t kTrainLimit      = 400000;
constexpr double   kCornerNoise     = 2.2;
constexpr double   kCornerOffset    = 19.5;

// Levels -48, 0 and +48 LSB joined by straight lines between symbol centres,
// no pre- or postcursor. The harness seed stays apart from the channel seed,
// so these channels are not those of train_accuracy.
HarnessConfig linear_channel(uint64_t seed, double noise) {
  HarnessConfig  config = HarnessConfig::seeded(seed);
  ChannelConfig& channel = config.channel;
  channel.seed           = kChannelSeedBase + seed;
  channel.skew_ui        = 4.0;
  channel.offset_codes   = 20.0;
  channel.level_lsb      = 48.0;
  channel.precursor      = 0.0;
  channel.postcursor     = 0.0;
  channel.edge_ui        = 1.0;
  channel.noise_lsb      = noise;
  return config;
}

double seed_noise(uint64_t seed) { return kNoiseLevels[(seed + kNoiseCount - 1) % kNoiseCount]; }

// ============================================================================
// Analytic centres
// ============================================================================
// Phases from the lane settings formulas. A slicer offset moves the compare
// level, so each threshold centre is the nominal code less the offset.
using Centres = std::array<double, kSettingKinds>;

Centres spec_centres(Channel& channel, int lane, int rl, int gate) {
  Centres centres{};
  centres[kReadPhase] = 64.0 * (40.0 * (rl - gate + 6) + channel.rx_skew(lane) + 0.5);
  centres[kUpperCode] = 88.0 - channel.upper_offset(lane);
  centres[kLowerCode] = 40.0 - channel.lower_offset(lane);
  if (lane < kTxLanes) centres[kWritePhase] = 64.0 * (8.0 - channel.tx_skew(lane));
  return centres;
}

// ============================================================================
// Training and its figures
// ============================================================================
struct Worst {
  std::array<double, kSettingKinds> error{};
  std::array<int, kSettingKinds>    lane{{-1, -1, -1, -1}};
};

void train_and_judge(Harness& h, const char* test, double noise, bool aggressor) {
  Apb&     apb     = h.apb();
  Channel& channel = h.channel();

  // Set-up as in train_accuracy
  h.reset();
  h.program_timing();
  h.disable_tracking();
  if (aggressor) {
    apb.wr(PK_REG_PATTERN, 1);
    apb.wr(PK_REG_VICTIM, kVictims);
  }
  uint32_t pattern = aggressor ? 1 : 0;
  uint32_t victims = aggressor ? kVictims : 0;
  h.check(apb.rd(PK_REG_PATTERN) == pattern && apb.rd(PK_REG_VICTIM) == victims,
          "%s: PATTERN 0x%x VICTIM 0x%05x read back", test, apb.rd(PK_REG_PATTERN),
          apb.rd(PK_REG_VICTIM));

  uint64_t clocks = 0;
  bool     done   = h.train(test, kTrainLimit + 100000, kTrainLimit + 20000, &clocks);
  uint32_t train_clocks = apb.rd(PK_REG_TRAIN_CLOCKS);
  h.note("%s: training took %llu clocks, TRAIN_CLOCKS %u", test,
         static_cast<unsigned long long>(clocks), train_clocks);
  if (!done) return;
  h.check(clocks <= kTrainLimit, "%s: training took %llu clocks, limit %llu", test,
          static_cast<unsigned long long>(clocks), static_cast<unsigned long long>(kTrainLimit));

  uint32_t pass = apb.rd(PK_REG_LANE_PASS);
  uint32_t dead = apb.rd(PK_REG_LANE_DEAD);
  int      rl   = h.timing().rl;
  int      gate = h.restored_gate();
  h.note("%s: RL %d, gate %d, LANE_PASS 0x%05x, LANE_DEAD 0x%05x", test, rl, gate, pass, dead);
  h.check(pass == (1u << kRxLanes) - 1 && dead == 0, "%s: LANE_PASS 0x%05x LANE_DEAD 0x%05x", test,
          pass, dead);

  // Per-lane table
  static const char* const names[kSettingKinds] = {"read phase", "write phase", "upper threshold",
                                                   "lower threshold"};
  static const SettingKind order[kSettingKinds] = {kReadPhase, kWritePhase, kUpperCode,
                                                   kLowerCode};
  h.note("%s: lane  rx skew  tx skew  offsets        read (centre)       error  "
         "write (centre)    error  upper (centre)  error  lower (centre)  error",
         test);
  Worst worst;
  for (int lane = 0; lane < kRxLanes; ++lane) {
    Centres  centres = spec_centres(channel, lane, rl, gate);
    uint32_t rx      = apb.lane_rd(lane, PK_LN_LIVE_RX);
    std::array<int, kSettingKinds> live{};
    live[kReadPhase] = static_cast<int>(PK_LN_RX_PHASE(rx));
    live[kUpperCode] = static_cast<int>(PK_LN_RX_UPPER(rx));
    live[kLowerCode] = static_cast<int>(PK_LN_RX_LOWER(rx));
    if (lane < kTxLanes) {
      live[kWritePhase] = static_cast<int>(PK_LN_TX_PHASE(apb.lane_rd(lane, PK_LN_LIVE_TX)));
    }
    std::array<double, kSettingKinds> error{};
    for (int kind = 0; kind < kSettingKinds; ++kind) error[kind] = live[kind] - centres[kind];

    char tx_skew[16] = "      -";
    char write[40]   = "   -                    ";
    if (lane < kTxLanes) {
      std::snprintf(tx_skew, sizeof(tx_skew), "%+7.3f", channel.tx_skew(lane));
      std::snprintf(write, sizeof(write), "%4d (%7.2f)  %+6.2f", live[kWritePhase],
                    centres[kWritePhase], error[kWritePhase]);
    }
    h.note("%s: %4d  %+7.3f  %s  %+6.2f/%+6.2f  %5d (%8.2f)  %+6.2f  %s  %3d (%6.2f)  %+5.2f  "
           "%3d (%6.2f)  %+5.2f",
           test, lane, channel.rx_skew(lane), tx_skew, channel.upper_offset(lane),
           channel.lower_offset(lane), live[kReadPhase], centres[kReadPhase],
           error[kReadPhase], write, live[kUpperCode], centres[kUpperCode],
           error[kUpperCode], live[kLowerCode], centres[kLowerCode], error[kLowerCode]);
    uint32_t rx_edge  = apb.lane_rd(lane, PK_LN_EDGE_RX);
    uint32_t thr_edge = apb.lane_rd(lane, PK_LN_EDGE_THR);
    char     tx_edges[24] = "";
    if (lane < kTxLanes) {
      uint32_t tx_edge = apb.lane_rd(lane, PK_LN_EDGE_TX);
      std::snprintf(tx_edges, sizeof(tx_edges), ", tx %u..%u", tx_edge & 0x3FF,
                    (tx_edge >> 16) & 0x3FF);
    }
    h.note("%s: %4d  edges rx %u..%u, upper %u..%u, lower %u..%u%s", test, lane,
           rx_edge & 0x1FFF, (rx_edge >> 16) & 0x1FFF, thr_edge & 0x7F, (thr_edge >> 8) & 0x7F,
           (thr_edge >> 16) & 0x7F, (thr_edge >> 24) & 0x7F, tx_edges);

    // The model's own eye must sit on the formulas, or the channel is not of
    // this kind and the figures mean nothing.
    std::array<double, kSettingKinds> model{};
    model[kReadPhase] = channel.read_phase_centre(lane, rl, gate);
    model[kUpperCode] = channel.upper_centre(lane);
    model[kLowerCode] = channel.lower_centre(lane);
    if (lane < kTxLanes) model[kWritePhase] = channel.write_phase_centre(lane);
    h.check(channel.rx_eye(lane).open && (lane >= kTxLanes || channel.tx_eye(lane).open),
            "%s: lane %d eye of the channel model closed", test, lane);

    for (SettingKind kind : order) {
      if (kind == kWritePhase && lane >= kTxLanes) continue;
      double limit = (kind == kReadPhase || kind == kWritePhase) ? kTargetSteps : kTargetCodes;
      h.check(std::fabs(model[kind] - centres[kind]) < 0.01,
              "%s: lane %d %s centre of the channel model %.3f, formula %.3f", test, lane,
              names[kind], model[kind], centres[kind]);
      h.check(std::fabs(error[kind]) <= limit, "%s: lane %d %s %d, centre %.2f, %.2f off", test,
              lane, names[kind], live[kind], centres[kind], error[kind]);
      if (worst.lane[kind] < 0 || std::fabs(error[kind]) > worst.error[kind]) {
        worst.error[kind] = std::fabs(error[kind]);
        worst.lane[kind]  = lane;
      }
    }
  }

  // Summary
  double phase     = std::max(worst.error[kReadPhase], worst.error[kWritePhase]);
  double threshold = std::max(worst.error[kUpperCode], worst.error[kLowerCode]);
  h.note("%s: worst read phase %.2f steps (lane %d), write phase %.2f steps (lane %d), upper "
         "%.2f codes (lane %d), lower %.2f codes (lane %d)",
         test, worst.error[kReadPhase], worst.lane[kReadPhase], worst.error[kWritePhase],
         worst.lane[kWritePhase], worst.error[kUpperCode], worst.lane[kUpperCode],
         worst.error[kLowerCode], worst.lane[kLowerCode]);
  h.note("%s: result noise %.2f LSB, worst phase %.2f steps, worst threshold %.2f codes, "
         "%llu clocks",
         test, noise, phase, threshold, static_cast<unsigned long long>(clocks));
}

// ============================================================================
// train_noise
// ============================================================================
int test_train_noise(const TestArgs& args) {
  const char* test  = "train_noise";
  double      noise = seed_noise(args.seed);
  Harness     h(linear_channel(args.seed, noise));
  h.note("%s: noise %.2f LSB at every slicer, channel seed 0x%llx, victims 0x%05x", test, noise,
         static_cast<unsigned long long>(kChannelSeedBase + args.seed), kVictims);
  train_and_judge(h, test, noise, true);
  h.finish();
  return h.errors();
}

// ============================================================================
// train_offset_corner
// ============================================================================
// One lane's upper slicer offset at -19.5 codes and lower at +19.5 codes puts
// its +1 level past code 127 and its -1 level below code 0, out of reach of
// both threshold sweeps. The aggressor pattern stays off here.
int test_train_offset_corner(const TestArgs& args) {
  const char* test   = "train_offset_corner";
  int         corner = static_cast<int>((args.seed * 7) % kRxLanes);
  Harness     h(linear_channel(args.seed, kCornerNoise));
  h.channel().set_offsets(corner, -kCornerOffset, kCornerOffset);
  h.note("%s: noise %.2f LSB, channel seed 0x%llx, lane %d offsets %+.1f/%+.1f, eyes at %.1f "
         "and %.1f, aggressor pattern off",
         test, kCornerNoise, static_cast<unsigned long long>(kChannelSeedBase + args.seed), corner,
         -kCornerOffset, kCornerOffset, 88.0 + kCornerOffset, 40.0 - kCornerOffset);
  train_and_judge(h, test, kCornerNoise, false);
  h.finish();
  return h.errors();
}

}  // namespace

const std::vector<TestInfo>& acc_tests() {
  static const std::vector<TestInfo> list = {
      {"train_noise", test_train_noise, false},
      {"train_offset_corner", test_train_offset_corner, false},
  };
  return list;
}

}  // namespace pk

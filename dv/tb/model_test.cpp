// ============================================================================
// model_test.cpp : self-test of the code, channel and DRAM models
// ============================================================================
#include <array>
#include <cmath>
#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <filesystem>
#include <fstream>
#include <map>
#include <stdexcept>
#include <string>
#include <vector>

#include "channel.h"
#include "code.h"
#include "dram.h"
#include "tlm.h"

namespace pk {
namespace {

// ----------------------------------------------------------------------------
// Check counting
// ----------------------------------------------------------------------------
int checks = 0;
int failures = 0;
const char* group_name = "";

void check(bool condition, const char* format, ...)
    __attribute__((format(printf, 2, 3)));

void check(bool condition, const char* format, ...) {
  ++checks;
  if (condition) return;
  ++failures;
  std::printf("FAIL %s: ", group_name);
  va_list args;
  va_start(args, format);
  std::vprintf(format, args);
  va_end(args);
  std::printf("\n");
}

bool near(double a, double b, double tolerance) {
  return std::fabs(a - b) <= tolerance;
}

// Plain xorshift for stimulus, apart from the models' own generators
struct Stimulus {
  uint64_t state;
  explicit Stimulus(uint64_t seed) : state(seed * 2654435761u + 1) {}
  uint64_t next() {
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return state;
  }
  int level() { return int(next() % 3) - 1; }
};

const uint8_t N = kSymNeg;
const uint8_t Z = kSymZero;
const uint8_t P = kSymPos;
const uint8_t B = kSymBubble;

// ----------------------------------------------------------------------------
// Link of channel and DRAM, with a scripted PHY in place of the slice
// ----------------------------------------------------------------------------
struct Link {
  Channel channel;
  Dram dram;
  int64_t now = 0;
  std::array<uint8_t, kRxLanes> rx_pi{};
  std::array<uint8_t, kRxLanes> upper{};
  std::array<uint8_t, kRxLanes> lower{};
  std::array<uint8_t, kTxLanes> tx_pi{};
  uint32_t term = (1u << kRxLanes) - 1;
  std::map<int64_t, std::array<int, kTxLanes>> tx_stream;  // launch UI, code
  std::multimap<int64_t, std::pair<int, uint32_t>> commands;
  std::map<int64_t, std::array<Symbols, kRxLanes>> rx;      // interval
  std::array<std::vector<int8_t>, kRxLanes> streams;        // levels by UI
  int64_t streamed = 0;

  Link(const ChannelConfig& config, const LineCode& code)
      : channel(config), dram(channel, code) {
    rx_pi.fill(32);
    upper.fill(88);
    lower.fill(40);
  }

  void command(int64_t clock, int op, uint32_t addr) {
    commands.emplace(clock, std::make_pair(op, addr));
  }

  // Write data leaves with write phase 64 d + pi, symbol j at launch UI
  // 40(c + WL) + d + j, so the DRAM samples its centre when skew is 0.
  void send(int64_t dram_clock, int wl, int write_phase,
            const std::array<Symbols, kDqLanes>& symbols) {
    int delay = write_phase / kPiSteps;
    for (int lane = 0; lane < kTxLanes; ++lane) tx_pi[lane] = uint8_t(write_phase % kPiSteps);
    for (int j = 0; j < kSyms; ++j) {
      auto& slot = tx_stream[40 * (dram_clock + wl) + delay + j];
      for (int lane = 0; lane < kDqLanes; ++lane) slot[lane] = symbols[lane][j];
    }
  }

  // As send, with a write phase per lane
  void send_lanes(int64_t dram_clock, int wl, const int* write_phase,
                  const std::array<Symbols, kDqLanes>& symbols) {
    for (int lane = 0; lane < kDqLanes; ++lane) {
      int delay = write_phase[lane] / kPiSteps;
      tx_pi[lane] = uint8_t(write_phase[lane] % kPiSteps);
      for (int j = 0; j < kSyms; ++j) {
        auto found = tx_stream.find(40 * (dram_clock + wl) + delay + j);
        if (found == tx_stream.end()) {
          found = tx_stream.emplace(40 * (dram_clock + wl) + delay + j,
                                    std::array<int, kTxLanes>{}).first;
          found->second.fill(-1);
        }
        found->second[lane] = symbols[lane][j];
      }
    }
  }

  void step() {
    std::array<Symbols, kTxLanes> words{};
    bool enable = false;
    for (int lane = 0; lane < kTxLanes; ++lane) words[lane].fill(Z);
    for (int i = 0; i < kSyms; ++i) {
      auto found = tx_stream.find(40 * (now + 1) + i);
      if (found == tx_stream.end()) continue;
      enable = true;
      for (int lane = 0; lane < kTxLanes; ++lane)
        if (found->second[lane] >= 0) words[lane][i] = uint8_t(found->second[lane]);
    }
    channel.tx_clock(now, words.data(), enable, tx_pi.data());

    auto range = commands.equal_range(now);
    int count = 0;
    for (auto entry = range.first; entry != range.second; ++entry, ++count)
      dram.clock(now, true, entry->second.first, entry->second.second);
    if (count == 0) dram.clock(now, false, 0, 0);

    // Continuous streams are driven a few clocks ahead, as the ring is short
    for (; streamed < 40 * (now + 3); ++streamed) {
      for (int lane = 0; lane < kRxLanes; ++lane)
        if (streamed < int64_t(streams[lane].size()))
          channel.drive(lane, streamed, streams[lane][streamed]);
    }

    std::array<Symbols, kRxLanes> samples{};
    channel.rx_clock(now, rx_pi.data(), upper.data(), lower.data(), term, samples.data());
    rx[now] = samples;
    ++now;
  }

  void run_to(int64_t clock) {
    while (now <= clock) step();
  }

  // Symbol of an RX lane at sample n
  uint8_t sample(int lane, int64_t n) const {
    auto found = rx.find(n / 40);
    return found == rx.end() ? 0xFF : found->second[lane][n % 40];
  }
};

std::string house_path() { return "rtl/include/pk_code.vh"; }

// ----------------------------------------------------------------------------
// Line code
// ----------------------------------------------------------------------------
void test_house_table() {
  group_name = "house table";
  LineCode code(house_path());

  // Pairs of the interface specification, levels (first, second)
  const int levels[8][2] = {{-1, -1}, {-1, 0}, {-1, 1}, {0, -1},
                            {0, 1},   {1, -1}, {1, 0},  {1, 1}};
  for (int v = 0; v < 8; ++v) {
    check(code.pair_first(v) == level_code(levels[v][0]) &&
              code.pair_second(v) == level_code(levels[v][1]),
          "value %d pair", v);
  }
  check(code.illegal_first() == Z && code.illegal_second() == Z, "illegal pair (0, 0)");
  check(code.crc_width() == 16, "CRC width %d", code.crc_width());
  check(code.crc_poly() == 0x1021, "CRC polynomial %x", code.crc_poly());
  check(code.crc_init() == 0xFFFF, "CRC init %x", code.crc_init());
  check((code.edc_hold() & ~uint64_t(0xFFFF)) == 0xA5C3A5C3A5C0000ull,
        "EDC hold %llx", (unsigned long long)code.edc_hold());

  // Pair k carries bits [3k+2:3k], symbol 2k first
  uint64_t word = 0;
  for (int k = 0; k < kPairs; ++k) word |= uint64_t((k * 5 + 3) % 8) << (3 * k);
  Symbols symbols;
  code.encode(word, symbols);
  bool ok = true;
  for (int k = 0; k < kPairs; ++k) {
    int v = (k * 5 + 3) % 8;
    ok &= symbols[2 * k] == level_code(levels[v][0]);
    ok &= symbols[2 * k + 1] == level_code(levels[v][1]);
  }
  check(ok, "encode of a word holding every value");

  // Value 5 in pair 0 and value 2 in pair 19: (+1,-1) then ... (-1,+1)
  code.encode(5 | (uint64_t(2) << 57), symbols);
  check(symbols[0] == P && symbols[1] == N && symbols[38] == N && symbols[39] == P,
        "encode of pair 0 and pair 19");

  // Decode, illegal pair and bubbles
  uint32_t flags = 0;
  check(code.decode(symbols, &flags) == (5 | (uint64_t(2) << 57)) && flags == 0,
        "decode of pair 0 and pair 19");
  code.encode(kLaneMask, symbols);
  symbols[10] = Z;
  symbols[11] = Z;
  symbols[38] = B;
  symbols[3] = B;
  uint64_t value = code.decode(symbols, &flags);
  check(flags == ((1u << 5) | (1u << 19) | (1u << 1)), "illegal flags %x", flags);
  uint64_t expected = kLaneMask & ~(uint64_t(7) << 15) & ~(uint64_t(7) << 57) &
                      ~(uint64_t(7) << 3);
  check(value == expected, "illegal pairs decode as 0");

  // Round trip
  Stimulus stimulus(7);
  ok = true;
  for (int i = 0; i < 2000; ++i) {
    uint64_t w = stimulus.next() & kLaneMask;
    code.encode(w, symbols);
    ok &= code.decode(symbols, &flags) == w && flags == 0;
    for (uint8_t s : symbols) ok &= s != B;
  }
  check(ok, "encode and decode round trip");
}

// Byte-wise CRC-16 with MSB-first bytes, written apart from the model
uint16_t crc16_bytes(const uint8_t* bytes, int count, uint16_t init) {
  uint16_t table[256];
  for (int i = 0; i < 256; ++i) {
    uint16_t r = uint16_t(i << 8);
    for (int b = 0; b < 8; ++b) r = uint16_t((r & 0x8000) ? (r << 1) ^ 0x1021 : r << 1);
    table[i] = r;
  }
  uint16_t crc = init;
  for (int i = 0; i < count; ++i)
    crc = uint16_t((crc << 8) ^ table[((crc >> 8) ^ bytes[i]) & 0xFF]);
  return crc;
}

void test_crc() {
  group_name = "CRC";
  LineCode code(house_path());

  // Published check value of this CRC (CRC-16/CCITT-FALSE) for "123456789"
  const char* message = "123456789";
  uint32_t reg = code.crc_init();
  for (int i = 0; i < 9; ++i)
    for (int b = 7; b >= 0; --b) reg = code.crc_step(reg, (unsigned(message[i]) >> b) & 1);
  check(reg == 0x29B1, "check value %04x, expected 29b1", reg);

  // A group is fed from bit 0; a byte-wise CRC sees bits 8m..8m+7, MSB first
  Stimulus stimulus(11);
  bool ok = true;
  for (int trial = 0; trial < 200; ++trial) {
    uint64_t lanes[kGroupDq];
    for (uint64_t& lane : lanes) lane = stimulus.next() & kLaneMask;
    if (trial == 0)
      for (uint64_t& lane : lanes) lane = 0;
    uint8_t bytes[60] = {};
    for (int bit = 0; bit < kGroupBits; ++bit) {
      unsigned value = unsigned((lanes[bit / 60] >> (bit % 60)) & 1);
      bytes[bit / 8] |= uint8_t(value << (7 - bit % 8));
    }
    ok &= code.crc_group_serial(lanes) == crc16_bytes(bytes, 60, 0xFFFF);
    ok &= code.crc_group(lanes) == code.crc_group_serial(lanes);
    uint64_t edc = code.edc_word(lanes);
    ok &= (edc & 0xFFFF) == code.crc_group(lanes);
    ok &= (edc >> 16) == (0xA5C3A5C3A5C0000ull >> 16);
  }
  check(ok, "group CRC against a byte-wise CRC, and EDC word layout");
}

void check_table(const LineCode& code) {
  Symbols symbols;
  uint32_t flags;
  bool ok = true;
  for (int v = 0; v < 8; ++v) {
    uint64_t word = 0;
    for (int k = 0; k < kPairs; ++k) word |= uint64_t((v + k) % 8) << (3 * k);
    code.encode(word, symbols);
    ok &= code.decode(symbols, &flags) == word && flags == 0;
  }
  Stimulus stimulus(19);
  uint64_t crc_field = (uint64_t(1) << code.crc_width()) - 1;
  for (int trial = 0; trial < 50; ++trial) {
    uint64_t lanes[kGroupDq];
    for (uint64_t& lane : lanes) lane = stimulus.next() & kLaneMask;
    ok &= code.crc_group(lanes) == code.crc_group_serial(lanes);
    ok &= (code.edc_word(lanes) & crc_field) == code.crc_group(lanes);
    ok &= (code.edc_word(lanes) & ~crc_field) == (code.edc_hold() & ~crc_field);
  }
  symbols.fill(Z);
  symbols[0] = code.illegal_first();
  symbols[1] = code.illegal_second();
  symbols[3] = B;
  code.decode(symbols, &flags);
  ok &= (flags & 3) == 3;
  check(ok, "table %s round trip, illegal pair, CRC", code.path().c_str());
}

void test_code_reader() {
  group_name = "code reader";
  std::string name = (std::filesystem::temp_directory_path() / "pk_model_test_code.vh").string();
  const char* path = name.c_str();
  std::ofstream file(path);
  file << "/* other spelling of a table */\n"
          "localparam [1:0] NEG = PK_SYM_NEG, ZER = 2'b01;\n"
          "localparam [3:0] A = {ZER, NEG}; // 0 -1\n"
          "localparam [31:0] PK_PAIR_TABLE = {4'hF, 4'b0011, 4'h5, 4'h7,\n"
          "                                   A, {2{2'b11}} & 4'hC, 4'h1, 4'd0};\n"
          "localparam [3:0] PK_PAIR_ILLEGAL = 4'hD;\n"
          "localparam integer PK_CRC_W = 8;\n"
          "localparam [7:0] PK_CRC_POLY = 8'h07, PK_CRC_INIT = ~8'h00;\n"
          "localparam [59:0] PK_EDC_HOLD = {15{4'h9}} << 4;\n";
  file.close();
  try {
    LineCode code(path);
    // Entries as {second, first}: v1 = 4'h1 is (0, -1), v2 = 4'hC is (-1, +1)
    check(code.pair_first(0) == N && code.pair_second(0) == N, "entry 0");
    check(code.pair_first(1) == Z && code.pair_second(1) == N, "entry 1");
    check(code.pair_first(2) == N && code.pair_second(2) == P, "entry 2");
    check(code.pair_first(3) == N && code.pair_second(3) == Z, "entry 3");
    check(code.pair_first(7) == P && code.pair_second(7) == P, "entry 7");
    check(code.illegal_first() == Z && code.illegal_second() == P, "illegal pair");
    check(code.pair_value(Z, Z) == 5, "(0, 0) carries 5 here");
    check(code.crc_width() == 8 && code.crc_poly() == 7 && code.crc_init() == 0xFF,
          "CRC fields");
    check(code.edc_hold() == 0x999999999999990ull,
          "EDC hold %llx", (unsigned long long)code.edc_hold());
    Stimulus stimulus(13);
    bool same = true;
    for (int trial = 0; trial < 50; ++trial) {
      uint64_t lanes[kGroupDq];
      for (uint64_t& lane : lanes) lane = stimulus.next() & kLaneMask;
      same &= code.crc_group(lanes) == code.crc_group_serial(lanes);
      same &= (code.edc_word(lanes) & 0xFF) == code.crc_group(lanes);
      same &= (code.edc_word(lanes) >> 8) == (0x999999999999990ull >> 8);
    }
    check(same, "8-bit CRC by bytes and by bits, EDC word");
  } catch (const std::exception& error) {
    check(false, "reader threw: %s", error.what());
  }

  // A table with a repeated pair is refused
  std::ofstream bad(path);
  bad << "localparam [31:0] PK_PAIR_TABLE = 32'hFD73C100;\n"
         "localparam [3:0] PK_PAIR_ILLEGAL = 4'b0101;\n"
         "localparam integer PK_CRC_W = 16;\n"
         "localparam [15:0] PK_CRC_POLY = 16'h1021;\n"
         "localparam [15:0] PK_CRC_INIT = 16'hFFFF;\n"
         "localparam [59:0] PK_EDC_HOLD = 60'h0;\n";
  bad.close();
  bool refused = false;
  try {
    LineCode code(path);
  } catch (const std::exception&) {
    refused = true;
  }
  check(refused, "repeated pair refused");
  std::filesystem::remove(name);

  // The shared table follows PK_CODE_VH; it and the second table of the
  // codec tests must round-trip and agree with the bit-serial CRC
  check_table(LineCode::shared());
  const char* second = "dv/tests/cases/alt_code/pk_code.vh";
  if (std::filesystem::exists(second)) check_table(LineCode(second));
}

void test_packing() {
  group_name = "packing";
  uint32_t words[45] = {};
  Symbols in[kRxLanes];
  Stimulus stimulus(3);
  for (int lane = 0; lane < kRxLanes; ++lane) {
    for (uint8_t& s : in[lane]) s = uint8_t(stimulus.next() & 3);
    pack_symbols(words, lane, in[lane]);
  }
  bool ok = true;
  for (int lane = 0; lane < kRxLanes; ++lane) {
    Symbols out;
    unpack_symbols(words, lane, out);
    ok &= out == in[lane];
    for (int i = 0; i < kSyms; ++i)
      ok &= get_bits(words, 80 * lane + 2 * i, 2) == in[lane][i];
  }
  check(ok, "symbol bus packing");

  uint32_t data[30] = {};
  for (int lane = 0; lane < kDqLanes; ++lane) set_lane_word(data, lane, 0x0123456789ABCDEull + lane);
  ok = true;
  for (int lane = 0; lane < kDqLanes; ++lane)
    ok &= lane_word(data, lane) == 0x0123456789ABCDEull + lane;
  check(ok && get_bits(data, 60, 4) == 0xF, "data bus packing");
}

// ----------------------------------------------------------------------------
// Ternary PRBS
// ----------------------------------------------------------------------------
void test_prbs() {
  group_name = "PRBS";
  TernaryPrbs prbs;

  // s(0) = 1, worked by hand from s(t) = s(t-3) + s(t-8) mod 3
  prbs.load_seed(0x0001);
  const uint8_t expected[] = {1, 0, 0, 1, 0, 0, 1, 0, 1, 1, 0, 2, 1, 0, 0};
  bool ok = true;
  for (uint8_t trit : expected) ok &= prbs.next() == trit;
  check(ok, "first trits after seed 0x0001");

  // Field value 3 reads as 0
  prbs.load_seed(0xFFFF);
  ok = true;
  for (int i = 0; i < 100; ++i) ok &= prbs.next() == 0;
  check(ok, "seed of all 3s is the zero seed");

  // One cycle through every non-zero state
  for (uint16_t seed : {uint16_t(0x0001), uint16_t(0x9A62), uint16_t(0x2400)}) {
    prbs.load_seed(seed);
    std::array<uint8_t, 8> start = prbs.state();
    int period = 0;
    std::vector<bool> seen(6561, false);
    bool distinct = true;
    do {
      std::array<uint8_t, 8> state = prbs.state();
      int index = 0;
      for (uint8_t t : state) index = index * 3 + t;
      distinct &= !seen[index];
      seen[index] = true;
      prbs.next();
      ++period;
    } while (prbs.state() != start && period <= 7000);
    check(period == TernaryPrbs::kPeriod && distinct, "seed %04x period %d", seed, period);
  }
}

// ----------------------------------------------------------------------------
// Channel
// ----------------------------------------------------------------------------
std::array<Symbols, kDqLanes> encode_burst(const LineCode& code, const Burst& data);
Burst random_burst(Stimulus& stimulus);

void test_channel_ideal(const LineCode& code) {
  group_name = "channel ideal";
  ChannelConfig config = ChannelConfig::ideal();
  Link link(config, code);
  Stimulus stimulus(5);

  // Lane 0 skew 0, lane 1 +2.25 UI, lane 2 -3.5 UI; DRAM drives clock 10
  link.channel.set_rx_skew(1, 2.25);
  link.channel.set_rx_skew(2, -3.5);
  Symbols driven[3];
  for (int lane = 0; lane < 3; ++lane) {
    for (uint8_t& s : driven[lane]) s = level_code(stimulus.level());
    link.channel.drive_symbols(lane, 400, driven[lane]);
  }
  link.rx_pi[0] = 32;
  link.rx_pi[1] = 48;
  link.rx_pi[2] = 0;
  link.run_to(12);

  bool ok = true;
  for (int j = 0; j < kSyms; ++j) {
    ok &= link.sample(0, 400 + j) == driven[0][j];
    ok &= link.sample(1, 402 + j) == driven[1][j];
    ok &= link.sample(2, 397 + j) == driven[2][j];
  }
  check(ok, "skews 0, +2.25 and -3.5 UI sampled at their centres");
  check(link.sample(0, 399) == Z && link.sample(0, 440) == Z, "idle lane at the middle level");
  check(link.channel.rx_sample_of(1, 400, 48) == 402 &&
            link.channel.rx_sample_of(2, 400, 0) == 397 &&
            link.channel.rx_sample_of(0, 400, 32) == 400,
        "sample index helper");

  // Centres and the phase formulas of the lane settings
  check(near(link.channel.read_phase_centre(0, 8, 13), 64 * 40.5, 1e-6), "P at skew 0");
  check(near(link.channel.read_phase_centre(1, 8, 13), 64 * (40 + 2.75), 1e-6),
        "P at skew 2.25 is %.3f", link.channel.read_phase_centre(1, 8, 13));
  check(near(Channel::read_phase_formula(12, 10, -3.5), 64 * (40.0 * 8 - 3.0), 1e-9),
        "P formula");
  check(near(Channel::write_phase_formula(1.5), 416, 1e-9), "Q formula");
  check(near(link.channel.rx_centre_pi(1), 48, 1e-6), "centre PI within the UI");
  check(near(link.channel.upper_centre(0), 88, 1e-6) &&
            near(link.channel.lower_centre(0), 40, 1e-6),
        "nominal threshold centres 88 and 40");

  // Slicing at nominal thresholds: a bubble needs the thresholds crossed
  link.upper[0] = 30;
  link.lower[0] = 100;
  link.channel.drive(0, 40 * 20 + 5, 0);
  link.run_to(25);
  check(link.sample(0, 40 * 25 + 5) == B, "crossed thresholds give a bubble on level 0");
}

void test_channel_slicer() {
  group_name = "channel slicer";
  ChannelConfig config = ChannelConfig::ideal();
  config.noise_lsb = 2.0;
  Channel channel(config);
  channel.set_offsets(0, 5.0, -3.0);

  // Idle terminated lane at 0 LSB: code 64 - offset toggles half the time
  std::array<uint8_t, kRxLanes> pi{}, upper{}, lower{};
  upper.fill(88);
  lower.fill(40);
  Symbols out[kRxLanes];
  int64_t tick = 0;
  auto ones = [&](int upper_code, int lower_code, int* lower_ones) {
    upper[0] = uint8_t(upper_code);
    lower[0] = uint8_t(lower_code);
    int count = 0;
    *lower_ones = 0;
    for (int64_t clock = 0; clock < 200; ++clock) {
      channel.rx_clock(tick++, pi.data(), upper.data(), lower.data(),
                       0x3FFFF, out);
      if (clock < config.settle_clocks) continue;
      for (uint8_t s : out[0]) {
        count += (s >> 1) & 1;
        *lower_ones += s & 1;
      }
    }
    return count / double(196 * 40);
  };
  int lower_ones = 0;
  double half = ones(59, 67, &lower_ones);
  check(near(half, 0.5, 0.03), "upper at code 59 high %.3f of samples", half);
  check(near(lower_ones / double(196 * 40), 0.5, 0.03), "lower at code 67 high %.3f",
        lower_ones / double(196 * 40));
  double below = ones(55, 40, &lower_ones);
  check(near(below, 0.977, 0.015), "upper 2 sigma below its toggle point high %.3f", below);
  double far = ones(80, 40, &lower_ones);
  check(far == 0.0, "upper far above the middle level never high");

  // Undriven and unterminated lanes float
  std::array<uint8_t, kRxLanes> thr_u{}, thr_l{};
  thr_u.fill(88);
  thr_l.fill(40);
  int bubbles = 0;
  for (int64_t clock = 0; clock < 20; ++clock) {
    channel.rx_clock(tick++, pi.data(), thr_u.data(), thr_l.data(), 0x3FFFE, out);
    for (uint8_t s : out[0]) bubbles += s == B;
    for (uint8_t s : out[1]) bubbles += 1000 * (s != Z);
  }
  check(bubbles > 50 && bubbles < 1000, "floating lane random, terminated lane quiet (%d)",
        bubbles);
}

void test_channel_settle(const LineCode& code) {
  group_name = "channel settle";
  ChannelConfig config = ChannelConfig::ideal();
  config.settle_clocks = 4;
  Link link(config, code);
  Link reference(config, code);
  Stimulus stimulus(9);
  for (int64_t ui = 0; ui < 40 * 60; ++ui) {
    for (int lane = 0; lane < kRxLanes; ++lane) {
      int8_t level = int8_t(stimulus.level());
      link.streams[lane].push_back(level);
      reference.streams[lane].push_back(level);
    }
  }

  link.run_to(19);
  link.rx_pi[3] = 40;      // a PI change on lane 3 at clock 20
  link.run_to(29);
  link.upper[4] = 90;      // a threshold change on lane 4 at clock 30
  link.run_to(40);
  reference.rx_pi[3] = 40;
  reference.upper[4] = 90;
  for (int64_t c = 0; c < 41; ++c) reference.step();

  auto same = [&](int lane, int64_t clock) {
    return link.rx[clock][lane] == reference.rx[clock][lane];
  };
  bool garbled = true;
  for (int64_t c = 20; c < 24; ++c) garbled &= !same(3, c);
  for (int64_t c = 30; c < 34; ++c) garbled &= !same(4, c);
  check(garbled, "samples garbled for SETTLE clocks after a code change");
  check(same(3, 24) && same(3, 19) && same(4, 34) && same(4, 29) && same(5, 21),
        "samples clean outside the settle window and on other lanes");
  check(!link.channel.rx_settled(3, 23) && link.channel.rx_settled(3, 24),
        "settled query");
  check(link.channel.rx_changes(3) == 1 && link.channel.rx_changes(4) == 1, "change counts");

  // A TX PI change in the clock that carries a write garbles that lane only
  Link writer(config, code);
  Stimulus data_stimulus(27);
  Burst data = random_burst(data_stimulus);
  writer.command(50, kOpWr, 0x40);
  writer.send(50, 2, 512, encode_burst(code, data));
  writer.run_to(50);
  writer.tx_pi[0] = 16;
  writer.run_to(60);
  Burst stored = writer.dram.read_memory(0x40);
  bool others = true;
  for (int lane = 1; lane < kDqLanes; ++lane) others &= stored[lane] == data[lane];
  check(stored[0] != data[0] && others, "write garbled on the lane whose TX PI changed");
  check(!writer.channel.tx_settled(0, 54) && writer.channel.tx_settled(0, 55) &&
            writer.channel.tx_changes(0) == 1 && writer.channel.tx_changes(1) == 0,
        "TX settle window and change counts");

  // Injection into a given sample
  link.channel.inject_rx(6, 40 * 45 + 17, B);
  link.channel.inject_rx(7, 40 * 45 + 0, Z);
  link.run_to(46);
  check(link.sample(6, 40 * 45 + 17) == B && link.sample(7, 40 * 45) == Z,
        "injected samples");
}

// Eyes of the moderate channel, checked against the figures it promises and
// against a sweep of its own samples
void test_channel_eye(const LineCode& code) {
  group_name = "channel eye";
  ChannelConfig config = ChannelConfig::moderate();
  config.seed = 21;
  Link link(config, code);
  Channel& channel = link.channel;

  bool widths = true;
  for (int lane = 0; lane < kRxLanes; ++lane) {
    const LaneEye& eye = channel.rx_eye(lane);
    double height = eye.upper_high - eye.upper_low;
    widths &= eye.open && eye.width_ui() > 0.55 && eye.width_ui() < 0.65;
    widths &= height > 27 && height < 33;
    widths &= near(eye.centre_ui, channel.rx_skew(lane) + 0.5, 1e-6);
    widths &= near(eye.upper_centre, 88 - channel.upper_offset(lane), 1e-6);
    widths &= near(eye.lower_centre, 40 - channel.lower_offset(lane), 1e-6);
    widths &= std::fabs(channel.rx_skew(lane)) <= 4.0;
    widths &= std::fabs(channel.upper_offset(lane)) <= 20.0;
  }
  for (int lane = 0; lane < kTxLanes; ++lane) {
    const LaneEye& eye = channel.tx_eye(lane);
    widths &= eye.open && eye.width_ui() > 0.55 && eye.width_ui() < 0.65;
    widths &= near(channel.write_phase_centre(lane),
                   Channel::write_phase_formula(channel.tx_skew(lane)), 1e-4);
  }
  const LaneEye& eye0 = channel.rx_eye(0);
  std::printf("  moderate eye: %.3f UI wide, upper %.1f codes, lower %.1f codes\n",
              eye0.width_ui(), eye0.upper_high - eye0.upper_low,
              eye0.lower_high - eye0.lower_low);
  check(widths, "moderate eyes near 0.6 UI by 30 codes, centred on the skew");

  // Random levels on every lane, then a read-phase sweep of lane 5 at its
  // centred thresholds; the passing run must be centred on the analytic eye
  Stimulus stimulus(17);
  const int lane = 5;
  const int points = 96;
  const int clocks_per_point = 60;
  const int threshold_clocks = 80 * 40;
  std::vector<uint8_t> levels;
  for (int64_t ui = 0; ui < 40 * (points * clocks_per_point + threshold_clocks + 20); ++ui) {
    int level = stimulus.level();
    levels.push_back(uint8_t(level + 1));
    link.streams[lane].push_back(int8_t(level));
  }
  link.upper[lane] = uint8_t(std::lround(channel.upper_centre(lane)));
  link.lower[lane] = uint8_t(std::lround(channel.lower_centre(lane)));
  double centre_ui = channel.rx_eye(lane).centre_ui;
  int base = int(std::floor(centre_ui * 64)) - points / 2;
  std::vector<int> errors(points, 0);
  std::vector<int> open(points, 0);
  for (int point = 0; point < points; ++point) {
    int phase = base + point;   // in PI steps after the DRAM symbol start
    int whole = int(std::floor(phase / 64.0));
    link.rx_pi[lane] = uint8_t(phase - 64 * whole);
    int64_t first = link.now;
    link.run_to(first + clocks_per_point - 1);
    for (int64_t c = first + config.settle_clocks; c < first + clocks_per_point; ++c) {
      for (int i = 0; i < kSyms; ++i) {
        int64_t k = 40 * c + i - whole;   // DRAM symbol seen by sample n
        if (k < 0 || k >= int64_t(levels.size())) continue;
        errors[point] += link.sample(lane, 40 * c + i) != level_code(levels[k] - 1);
      }
    }
    open[point] = channel.rx_open_at(lane, phase / 64.0, link.upper[lane], link.lower[lane]);
  }
  int best = -1, best_length = 0, start = -1;
  for (int point = 0; point <= points; ++point) {
    bool pass = point < points && errors[point] == 0;
    if (pass && start < 0) start = point;
    if (!pass && start >= 0) {
      if (point - start > best_length) { best_length = point - start; best = start; }
      start = -1;
    }
  }
  double measured = (base + best + (best_length - 1) / 2.0) / 64.0;
  std::printf("  lane %d sweep: %d passing steps, centre %.3f UI, analytic %.3f UI\n", lane,
              best_length, measured, centre_ui);
  check(best_length > 30 && best_length < 48, "passing run %d steps", best_length);
  check(near(measured, centre_ui, 1.5 / 64), "measured centre %.4f, analytic %.4f", measured,
        centre_ui);
  bool consistent = true;
  for (int point = 0; point < points; ++point)
    if (open[point]) consistent &= errors[point] == 0;
  check(consistent, "no error wherever the open check holds");
  int open_count = 0;
  for (int value : open) open_count += value;
  check(open_count > 20 && open_count < best_length, "open check narrower than the pass run (%d)",
        open_count);

  // Threshold sweep of the upper slicer at the centre phase
  int phase = int(std::lround(centre_ui * 64 - 0.5));
  int whole = int(std::floor(phase / 64.0));
  link.rx_pi[lane] = uint8_t(phase - 64 * whole);
  link.lower[lane] = uint8_t(std::lround(channel.lower_centre(lane)));
  std::vector<int> upper_errors(128, 0);
  int64_t budget = int64_t(levels.size()) / 40 - 2;
  int code_first = 50, code_last = 127;
  int per_code = std::max<int64_t>(8, (budget - link.now) / (code_last - code_first + 1));
  for (int thr = code_first; thr <= code_last && link.now + per_code < budget; ++thr) {
    link.upper[lane] = uint8_t(thr);
    int64_t first = link.now;
    link.run_to(first + per_code - 1);
    for (int64_t c = first + config.settle_clocks; c < first + per_code; ++c) {
      for (int i = 0; i < kSyms; ++i) {
        int64_t k = 40 * c + i - whole;
        bool expected_upper = levels[k] == 2;
        upper_errors[thr] += ((link.sample(lane, 40 * c + i) >> 1) & 1) != expected_upper;
      }
    }
  }
  int low = -1, high = -1;
  for (int thr = code_first; thr <= code_last; ++thr) {
    if (upper_errors[thr] == 0 && low < 0) low = thr;
    if (upper_errors[thr] == 0) high = thr;
  }
  double centre_code = (low + high) / 2.0;
  std::printf("  lane %d upper sweep: codes %d to %d pass, analytic centre %.2f\n", lane, low,
              high, channel.upper_centre(lane));
  check(low > 0 && near(centre_code, channel.upper_centre(lane), 1.5),
        "upper threshold sweep centre %.1f, analytic %.2f", centre_code,
        channel.upper_centre(lane));

  // Closed lane: no open eye, and the open check refuses every setting
  channel.set_closed(7, true);
  check(!channel.rx_eye(7).open && !channel.rx_open_at(7, channel.rx_skew(7) + 0.5, 88, 40),
        "closed lane has no eye");
}

void test_channel_drift(const LineCode& code) {
  group_name = "channel drift";
  ChannelConfig config = ChannelConfig::ideal();
  config.drift = true;
  config.timing_drift_clocks = 100;
  config.threshold_drift_clocks = 200;
  Link link(config, code);
  link.channel.set_drift_direction(DriftKind::RxTiming, 0, 1);
  link.channel.set_drift_direction(DriftKind::Upper, 0, -1);
  link.channel.set_drift_direction(DriftKind::Lower, 0, 1);
  link.channel.set_drift_direction(DriftKind::TxTiming, 3, -1);
  double rx = link.channel.rx_skew(0);
  double tx = link.channel.tx_skew(3);
  double upper = link.channel.upper_centre(0);
  double lower = link.channel.lower_centre(0);
  link.run_to(999);
  check(near(link.channel.rx_skew(0) - rx, 10.0 / 64, 1e-9), "RX timing drift %.4f UI",
        link.channel.rx_skew(0) - rx);
  check(near(link.channel.tx_skew(3) - tx, -10.0 / 64, 1e-9), "TX timing drift");
  check(near(link.channel.upper_centre(0) - upper, 5, 1e-9) &&
            near(link.channel.lower_centre(0) - lower, -5, 1e-9),
        "threshold drift, centres moved by %.1f and %.1f codes",
        link.channel.upper_centre(0) - upper, link.channel.lower_centre(0) - lower);
  check(link.channel.rx_changes(0) == 0, "drift is no code change");
}

// ----------------------------------------------------------------------------
// DRAM
// ----------------------------------------------------------------------------
std::array<Symbols, kDqLanes> encode_burst(const LineCode& code, const Burst& data) {
  std::array<Symbols, kDqLanes> symbols;
  for (int lane = 0; lane < kDqLanes; ++lane) code.encode(data[lane], symbols[lane]);
  return symbols;
}

Burst random_burst(Stimulus& stimulus) {
  Burst data;
  for (uint64_t& word : data) word = stimulus.next() & kLaneMask;
  return data;
}

// Burst of interval x on lane l as driven by the DRAM (ideal channel, PI 32)
Symbols interval_symbols(const Link& link, int lane, int64_t interval) {
  Symbols symbols;
  for (int j = 0; j < kSyms; ++j) symbols[j] = link.sample(lane, 40 * interval + j);
  return symbols;
}

void test_dram_read_write(const LineCode& code) {
  group_name = "DRAM read and write";
  Link link(ChannelConfig::ideal(), code);
  Dram& dram = link.dram;
  Stimulus stimulus(23);

  check(dram.rl() == 8 && dram.wl() == 2 && dram.wcrcl() == 4, "mode defaults");

  // RD at clock 20, RL 8: DQ and EDC lanes in interval 28
  Burst data = random_burst(stimulus);
  dram.write_memory(0x1234, data);
  link.command(20, kOpRd, 0x1234);
  link.run_to(30);
  bool ok = true;
  for (int lane = 0; lane < kDqLanes; ++lane) {
    Symbols expected;
    code.encode(data[lane], expected);
    ok &= interval_symbols(link, lane, 28) == expected;
  }
  for (int group = 0; group < kGroups; ++group) {
    Symbols expected;
    code.encode(code.edc_word(&data[8 * group]), expected);
    ok &= interval_symbols(link, 16 + group, 28) == expected;
  }
  Symbols middle;
  middle.fill(Z);
  ok &= interval_symbols(link, 0, 27) == middle && interval_symbols(link, 17, 29) == middle;
  check(ok, "RD drives its burst and EDC words in clock c + RL only");

  // Unwritten addresses read a fixed function of the address
  Link other(ChannelConfig::ideal(), code);
  check(dram.read_memory(0x77) == other.dram.read_memory(0x77) &&
            dram.read_memory(0x77) != dram.read_memory(0x78) && !dram.written(0x77),
        "unwritten contents");

  // MRW of RL 12 and WL 5, then a refused RL of 3
  link.command(40, kOpMrw, mrw_payload(kMrRl, 12));
  link.command(41, kOpMrw, mrw_payload(kMrWl, 5));
  link.command(42, kOpMrw, mrw_payload(kMrRl, 3));
  link.run_to(45);
  check(dram.rl() == 12 && dram.wl() == 5, "MRW of RL and WL");
  check(dram.errors().size() == 1 && dram.errors()[0].kind == DramError::ModeValue,
        "RL of 3 refused");
  dram.clear_errors();

  // WR at clock 60, WL 5, write phase 512: stored, CRC in interval 60 + 5 + 4
  Burst written = random_burst(stimulus);
  link.command(60, kOpWr, 0xBEEF);
  link.send(60, 5, 512, encode_burst(code, written));
  link.run_to(75);
  check(dram.written(0xBEEF) && dram.read_memory(0xBEEF) == written, "WR stored");
  std::array<Symbols, kDqLanes> sent = encode_burst(code, written);
  ok = true;
  for (int lane = 0; lane < kDqLanes; ++lane)
    for (int j = 0; j < kSyms; ++j)
      ok &= level_code(link.channel.dram_sample(lane, Channel::write_sample_ui(60, 5, j))) ==
            sent[lane][j];
  check(ok, "single DRAM samples agree with the burst sampler");
  ok = true;
  for (int group = 0; group < kGroups; ++group) {
    Symbols expected;
    code.encode(code.edc_word(&written[8 * group]), expected);
    ok &= interval_symbols(link, 16 + group, 69) == expected;
  }
  ok &= interval_symbols(link, 16, 68) == middle && interval_symbols(link, 0, 69) == middle;
  check(ok, "write CRC word in clock c + WL + WCRCL on the EDC lanes only");

  // Write phase and TX skew: skew 1.5 UI wants Q = 416 (delay 6, PI 32)
  link.channel.set_tx_skew(9, 1.5);
  Burst skewed = random_burst(stimulus);
  link.command(80, kOpWr, 0xC0DE);
  link.send(80, 5, 416, encode_burst(code, skewed));
  link.run_to(95);
  Burst stored = dram.read_memory(0xC0DE);
  check(stored[9] == skewed[9], "lane with TX skew 1.5 UI written at Q = 416");
  check(near(link.channel.write_phase_centre(9), 416, 1e-6), "write centre 416");
  link.channel.set_tx_skew(9, 0.0);

  // Illegal pair forced into a write: stored as 0 and counted
  uint64_t illegal_before = dram.write_illegal_pairs();
  Burst clean = random_burst(stimulus);
  clean[5] |= uint64_t(7) << 9;
  link.command(100, kOpWr, 0xD00D);
  link.send(100, 5, 512, encode_burst(code, clean));
  int64_t ui = Channel::write_sample_ui(100, 5, 6);
  link.channel.inject_tx(5, ui, code_level(code.illegal_first()));
  link.channel.inject_tx(5, ui + 1, code_level(code.illegal_second()));
  link.run_to(115);
  Burst expected = clean;
  expected[5] &= ~(uint64_t(7) << 9);
  check(dram.read_memory(0xD00D) == expected && dram.write_illegal_pairs() == illegal_before + 1,
        "illegal pair written as 0");
  ok = true;
  for (int group = 0; group < kGroups; ++group) {
    Symbols edc;
    code.encode(code.edc_word(&expected[8 * group]), edc);
    ok &= interval_symbols(link, 16 + group, 109) == edc;
  }
  check(ok, "write CRC of the decoded data");
  check(dram.errors().empty(), "no rule break so far");

  // Write CRC word meeting a later-issued read burst: the read burst wins
  link.command(120, kOpWr, 0xE000);
  link.send(120, 5, 512, encode_burst(code, written));
  link.command(117, kOpRd, 0x1234);   // RL 12: interval 129, the CRC word's
  link.run_to(140);
  ok = false;
  for (const DramEvent& event : dram.errors()) ok |= event.kind == DramError::EdcCollision;
  Symbols read_edc;
  code.encode(code.edc_word(&data[0]), read_edc);
  check(ok && interval_symbols(link, 16, 129) == read_edc, "EDC collision flagged, read wins");
}

// Write and read back through the moderate channel at the analytic centres,
// placed with the phase formulas of the lane settings
void test_round_trip(const LineCode& code) {
  group_name = "round trip";
  ChannelConfig config = ChannelConfig::moderate();
  config.seed = 5;
  Link link(config, code);
  Channel& channel = link.channel;
  const int rl = 8;
  const int wl = 2;
  const int gate = 13;

  int write_phase[kDqLanes];
  int position[kRxLanes];
  bool open = true;
  for (int lane = 0; lane < kRxLanes; ++lane) {
    int phase = int(std::lround(channel.read_phase_centre(lane, rl, gate)));
    position[lane] = phase / kPiSteps;
    link.rx_pi[lane] = uint8_t(phase % kPiSteps);
    link.upper[lane] = uint8_t(std::lround(channel.upper_centre(lane)));
    link.lower[lane] = uint8_t(std::lround(channel.lower_centre(lane)));
    open &= channel.rx_open(lane, phase, rl, gate, link.upper[lane], link.lower[lane]);
    open &= !channel.rx_open(lane, phase + 48, rl, gate, link.upper[lane], link.lower[lane]);
    if (lane < kDqLanes) {
      write_phase[lane] = int(std::lround(channel.write_phase_centre(lane)));
      open &= channel.tx_open(lane, write_phase[lane]);
      open &= !channel.tx_open(lane, write_phase[lane] + 40);
      open &= near(channel.write_phase_centre(lane),
                   Channel::write_phase_formula(channel.tx_skew(lane)), 1e-6);
    }
    open &= near(channel.read_phase_centre(lane, rl, gate),
                 Channel::read_phase_formula(rl, gate, channel.rx_skew(lane)), 1e-6);
  }
  check(open, "open at the centres, closed half a UI away, centres match the formulas");

  // 100 writes, then 100 reads of the same addresses
  Stimulus stimulus(41);
  std::vector<Burst> written;
  const int bursts = 100;
  for (int i = 0; i < bursts; ++i) {
    written.push_back(random_burst(stimulus));
    link.command(20 + 2 * i, kOpWr, uint32_t(0x100 + i));
    link.send_lanes(20 + 2 * i, wl, write_phase, encode_burst(code, written.back()));
  }
  int64_t reads = 20 + 2 * bursts + 20;
  for (int i = 0; i < bursts; ++i) link.command(reads + i, kOpRd, uint32_t(0x100 + i));
  link.run_to(reads + bursts + gate + 4);

  int stored = 0;
  int data_errors = 0;
  int crc_errors = 0;
  for (int i = 0; i < bursts; ++i) {
    stored += link.dram.read_memory(uint32_t(0x100 + i)) == written[i];
    int64_t framed = reads + i + gate;
    Burst data;
    for (int lane = 0; lane < kRxLanes; ++lane) {
      Symbols symbols;
      for (int j = 0; j < kSyms; ++j)
        symbols[j] = link.sample(lane, 40 * (framed - 6) + position[lane] + j);
      uint32_t flags;
      uint64_t word = code.decode(symbols, &flags);
      if (lane < kDqLanes) {
        data[lane] = word;
        data_errors += word != written[i][lane] || flags != 0;
      } else {
        crc_errors += word != code.edc_word(&written[i][kGroupDq * (lane - kDqLanes)]);
      }
    }
  }
  check(stored == bursts, "%d of %d writes stored unchanged", stored, bursts);
  check(data_errors == 0 && crc_errors == 0, "read back: %d lane errors, %d EDC errors",
        data_errors, crc_errors);
  check(link.dram.errors().empty(), "no rule break");
}

void test_dram_training(const LineCode& code) {
  group_name = "DRAM training";
  Link link(ChannelConfig::ideal(), code);
  Dram& dram = link.dram;

  // Lane 0 own PRBS seed 1, lane 1 aggressor, lane 2 fixed pattern,
  // lane 3 constant +1 inverted, lane 4 own PRBS inverted
  int64_t c = 10;
  link.command(c++, kOpMrw, mrw_payload(kMrSeed0 + 0, 0x0001));
  link.command(c++, kOpMrw, mrw_payload(kMrAggSeed, 0x0001));
  link.command(c++, kOpMrw, mrw_payload(kMrSource0 + 1, 1));
  link.command(c++, kOpMrw, mrw_payload(kMrSource0 + 2, 2));
  for (int a = 0; a < 5; ++a)
    link.command(c++, kOpMrw, mrw_payload(kMrFixed0 + a, uint16_t(0x1B1B ^ (a * 0x0404))));
  link.command(c++, kOpMrw, mrw_payload(kMrSource0 + 3, 3 | (3 << 2) | (1 << 4)));
  link.command(c++, kOpMrw, mrw_payload(kMrSeed0 + 4, 0x0001));
  link.command(c++, kOpMrw, mrw_payload(kMrSource0 + 4, 1 << 4));
  link.command(30, kOpRdtr, 0);
  link.command(31, kOpRdtr, 0);
  link.run_to(45);

  // s(t) = s(t-3) + s(t-8) from s(0) = 1, in a plain array
  std::vector<int> s(100, 0);
  s[0] = 1;
  for (int t = 8; t < 100; ++t) s[t] = (s[t - 3] + s[t - 8]) % 3;
  bool ok = true;
  for (int m = 0; m < 2; ++m) {
    Symbols lane0 = interval_symbols(link, 0, 38 + m);
    Symbols lane1 = interval_symbols(link, 1, 38 + m);
    Symbols lane4 = interval_symbols(link, 4, 38 + m);
    for (int j = 0; j < kSyms; ++j) {
      int level = s[8 + 40 * m + j] - 1;
      ok &= lane0[j] == level_code(level);
      ok &= lane1[j] == level_code(level);
      ok &= lane4[j] == level_code(-level);
    }
  }
  check(ok, "RDTR m returns s(8 + 40m + j), aggressor and inverted sources");
  Symbols fixed = interval_symbols(link, 2, 38);
  ok = true;
  for (int j = 0; j < kSyms; ++j) {
    uint16_t word = uint16_t(0x1B1B ^ ((j / 8) * 0x0404));
    ok &= fixed[j] == level_code(code_level(uint8_t((word >> (2 * (j % 8))) & 3)));
  }
  check(ok, "fixed pattern, symbol 8(a-4) in bits [1:0]");
  Symbols inverted = interval_symbols(link, 3, 39);
  Symbols negative;
  negative.fill(N);
  check(inverted == negative, "constant +1 inverted");
  ok = true;
  for (int lane = 5; lane < kRxLanes; ++lane) {
    // Zero seed: trit 0 throughout, level -1
    ok &= interval_symbols(link, lane, 38) == negative;
  }
  check(ok, "unseeded lanes return trit 0");

  // FIFO mode: WRTR bursts return in order, EDC lanes keep their source
  link.command(50, kOpMrw, mrw_payload(kMrTrain, 1));
  Stimulus stimulus(31);
  std::vector<std::array<Symbols, kDqLanes>> sent;
  for (int i = 0; i < 9; ++i) {
    std::array<Symbols, kDqLanes> burst = encode_burst(code, random_burst(stimulus));
    sent.push_back(burst);
    link.command(60 + 2 * i, kOpWrtr, 0);
    link.send(60 + 2 * i, dram.wl(), 512, burst);
  }
  link.run_to(85);
  check(dram.fifo_size() == 8 && dram.fifo_drops() == 1, "FIFO of 8, ninth WRTR dropped");
  for (int i = 0; i < 9; ++i) link.command(90 + i, kOpRdtr, 0);
  link.run_to(110);
  ok = true;
  for (int i = 0; i < 8; ++i)
    for (int lane = 0; lane < kDqLanes; ++lane)
      ok &= interval_symbols(link, lane, 98 + i) == sent[i][lane];
  check(ok, "RDTR pops the FIFO oldest first");
  Symbols middle;
  middle.fill(Z);
  check(interval_symbols(link, 0, 106) == middle && interval_symbols(link, 15, 106) == middle,
        "empty FIFO returns the middle level");
  check(interval_symbols(link, 17, 98) == negative, "EDC lane keeps its pattern source");
  check(dram.errors().empty(), "no rule break");
}

void test_dram_refresh(const LineCode& code) {
  group_name = "DRAM refresh";
  Link link(ChannelConfig::ideal(), code);
  Dram& dram = link.dram;
  dram.set_refresh(100, 20);

  link.command(10, kOpMrw, mrw_payload(kMrWcrcl, 6));
  link.command(150, kOpRef, 0);
  link.command(169, kOpRd, 0x10);
  link.command(161, kOpRdtr, 0);
  link.command(162, kOpMrw, mrw_payload(kMrTrain, 0));
  link.command(163, kOpWrtr, 0);
  link.command(164, kOpWr, 0x20);
  link.command(170, kOpWr, 0x30);
  link.command(172, kOpRd, 0x30);
  link.run_to(350);
  std::vector<DramError> kinds;
  for (const DramEvent& event : dram.errors()) kinds.push_back(event.kind);
  check(kinds.size() == 2 && kinds[0] == DramError::WriteInRefresh &&
            kinds[1] == DramError::ReadInRefresh,
        "RD and WR inside tRFC flagged, MRW, RDTR and WRTR served (%zu errors)", kinds.size());
  check(dram.errors().size() == 2 && dram.errors()[0].clock == 164 &&
            dram.errors()[1].clock == 169,
        "error clocks, RD in the last clock of tRFC flagged");
  link.run_to(351);
  check(dram.errors().size() == 3 && dram.errors()[2].kind == DramError::RefreshInterval &&
            dram.errors()[2].clock == 351,
        "missing REF flagged one clock past 2 x tREFI");
  check(dram.refresh_clocks() == std::vector<int64_t>{150}, "REF log");
  check(dram.commands().size() == 9 && dram.commands()[0].clock == 10, "command log");

  // The interval starts at the first command
  Link fresh(ChannelConfig::ideal(), code);
  fresh.dram.set_refresh(100, 20);
  fresh.command(50, kOpRef, 0);
  fresh.command(250, kOpRef, 0);
  fresh.command(440, kOpRef, 0);
  fresh.command(445, kOpRef, 0);
  fresh.run_to(600);
  check(fresh.dram.errors().size() == 1 &&
            fresh.dram.errors()[0].kind == DramError::RefreshInRefresh,
        "REF at 2 x tREFI accepted, REF inside tRFC flagged");
}


// ----------------------------------------------------------------------------
// Channel pair errors
// ----------------------------------------------------------------------------
void test_channel_pair_errors(const LineCode& code) {
  group_name = "channel pair errors";
  Link link(ChannelConfig::ideal(), code);
  Dram& dram = link.dram;
  Stimulus stimulus(31);
  Burst data = random_burst(stimulus);
  dram.write_memory(0x40, data);
  link.channel.set_pair_errors(3, 0.25, code.illegal_first(), code.illegal_second());
  link.channel.set_pair_errors(17, 0.1, code.illegal_first(), code.illegal_second());

  // Gate shut, then open, then shut again
  link.command(20, kOpRd, 0x40);
  link.run_to(21);
  link.channel.set_error_gate(true);
  link.command(22, kOpRd, 0x40);
  link.command(23, kOpRd, 0x40);
  link.run_to(23);
  link.channel.set_error_gate(false);
  link.command(24, kOpRd, 0x40);
  link.run_to(34);

  check(link.channel.replaced_pairs(3, 40 * 28) == 0 && link.channel.replaced_pairs(3, 40 * 32) == 0,
        "no pair replaced with the gate shut");
  const uint32_t every_fourth = 0x88888;
  check(link.channel.replaced_pairs(3, 40 * 30) == every_fourth &&
            link.channel.replaced_pairs(3, 40 * 31) == every_fourth,
        "rate 0.25: pairs 3, 7, 11, 15 and 19 of each burst (mask %05x)",
        link.channel.replaced_pairs(3, 40 * 30));
  check(link.channel.replaced_pairs(17, 40 * 30) == 0x80200 &&
            link.channel.replaced_pairs(17, 40 * 31) == 0x80200,
        "rate 0.1: pairs 9 and 19 of each burst (mask %05x)",
        link.channel.replaced_pairs(17, 40 * 30));
  check(link.channel.pairs_replaced(3) == 10 && link.channel.pairs_replaced(17) == 4 &&
            link.channel.pairs_replaced(4) == 0,
        "replaced pair counts");

  // The slicer reads the replaced pairs, and the other lanes are untouched
  uint32_t flags = 0;
  code.decode(interval_symbols(link, 3, 30), &flags);
  check(flags == every_fourth, "lane 3 decodes illegal pairs %05x", flags);
  Symbols expected;
  code.encode(data[3], expected);
  check(interval_symbols(link, 3, 28) == expected && interval_symbols(link, 3, 32) == expected,
        "lane 3 clean with the gate shut");
  bool ok = true;
  for (int lane = 0; lane < kDqLanes; ++lane) {
    if (lane == 3) continue;
    code.encode(data[lane], expected);
    ok &= interval_symbols(link, lane, 30) == expected;
  }
  check(ok, "other DQ lanes clean");

  // Rate 0 stops them, and a rate outside 0 to 1 is refused
  link.channel.set_pair_errors(3, 0.0, code.illegal_first(), code.illegal_second());
  link.channel.set_error_gate(true);
  link.command(40, kOpRd, 0x40);
  link.run_to(50);
  check(link.channel.replaced_pairs(3, 40 * 48) == 0, "rate 0 replaces nothing");
  bool refused = false;
  try {
    link.channel.set_pair_errors(3, 1.5, code.illegal_first(), code.illegal_second());
  } catch (const std::runtime_error&) {
    refused = true;
  }
  check(refused, "rate 1.5 refused");
}

// ----------------------------------------------------------------------------
// Monitor all-clear and retrain escalation
// ----------------------------------------------------------------------------
void test_monitor_quiet() {
  group_name = "monitor all-clear";
  tlm::MonitorConfig config;
  config.bucket_log2 = 2;
  config.lane_level  = 4;
  tlm::Monitor monitor(config);

  // Held before training is done, then until the first burst result
  monitor.wait_for_traffic();
  monitor.advance(100);
  check(monitor.waiting() && monitor.quiet() == 0, "held before training is done");
  monitor.traffic(100);
  check(!monitor.waiting() && monitor.quiet() == 0, "the first result ends the wait");
  monitor.advance(100 + 4 * 15);
  check(monitor.quiet() == 15 && !monitor.all_clear(), "15 boundaries (%d)", monitor.quiet());
  monitor.advance(100 + 4 * 16);
  check(monitor.all_clear(), "all-clear at the 16th boundary");

  // An alarm restarts the count, which runs again once the alarm has fallen
  monitor.illegal(5, 4, 170);
  check(monitor.lane_alarm(5) && monitor.quiet() == 0, "alarm restarts the count");
  monitor.advance(170 + 4 * 15);
  check(monitor.lane_alarm(5) && monitor.quiet() == 0, "alarm held for 15 buckets");
  monitor.advance(170 + 4 * 16);
  check(!monitor.lane_alarm(5) && monitor.quiet() == 1, "first quiet boundary with the alarm gone");
  monitor.advance(170 + 4 * 31);
  check(monitor.all_clear(), "all-clear 16 boundaries after the alarm fell");

  // The end of a retrain clears the windows and waits for traffic however
  // long the link stays idle
  monitor.illegal(2, 3, 300);
  monitor.retrain_done(310);
  check(monitor.lane_window(2) == 0 && monitor.quiet() == 0 && !monitor.all_clear(),
        "retrain end clears the windows and the count");
  check(monitor.illegal_count(2) == 3 && monitor.illegal_count(5) == 4, "exact counts kept");
  monitor.advance(310 + 4 * 100);
  check(monitor.waiting() && monitor.quiet() == 0, "idle link after a retrain");
  monitor.traffic(800);
  monitor.advance(800 + 4 * 16);
  check(monitor.all_clear(), "all-clear one window after the first result");

  // A first result with errors ends the wait and raises the alarm
  monitor.retrain_done(1000);
  monitor.traffic(1010);
  monitor.illegal(7, 9, 1010);
  check(!monitor.waiting() && monitor.lane_alarm(7) && monitor.quiet() == 0,
        "first result crossing the level");

  // A long gap passes the 16 boundaries at once
  monitor.advance(1000000);
  check(monitor.all_clear() && monitor.lane_window(7) == 0, "long gap");
}

void test_escalation_model() {
  group_name = "retrain escalation";
  using tlm::Escalation;

  // RETRAIN_LIMIT 2 with no all-clear between the retrains
  Escalation model(2);
  check(model.state() == 0, "idle");
  check(model.crossing() == Escalation::kRetrain && model.state() == 1, "first crossing");
  check(model.crossing() == Escalation::kIgnored, "crossing while needed dropped");
  model.grant();
  check(model.state() == 2 && model.count() == 0, "granted");
  check(model.crossing() == Escalation::kIgnored, "crossing while running dropped");
  check(!model.all_clear() && model.count() == 0, "all-clear while running");
  model.done();
  check(model.state() == 0 && model.count() == 1, "first retrain counted");
  model.crossing();
  model.grant();
  model.done();
  check(model.count() == 2, "second retrain counted");
  check(model.crossing() == Escalation::kStop && model.state() == 3, "third crossing stops");
  check(model.crossing() == Escalation::kIgnored && model.state() == 3, "stopped");
  check(model.all_clear() && model.state() == 0 && model.count() == 0, "all-clear restarts");
  check(!model.all_clear(), "all-clear with nothing to clear");

  // The count is kept through an all-clear while a retrain runs
  Escalation kept(2);
  kept.crossing();
  kept.grant();
  kept.done();
  kept.crossing();
  kept.grant();
  check(!kept.all_clear(), "all-clear inside the second retrain ignored");
  kept.done();
  check(kept.count() == 2 && kept.crossing() == Escalation::kStop, "stop after two retrains");

  // The count is kept through an all-clear while an eye scan runs
  Escalation scanned(1);
  scanned.crossing();
  scanned.grant();
  scanned.done();
  scanned.scan(true);
  check(!scanned.all_clear() && scanned.count() == 1, "all-clear inside an eye scan ignored");
  scanned.scan(false);
  check(scanned.all_clear() && scanned.count() == 0, "all-clear after the eye scan");

  // A software retrain is not counted, and a limit of 0 stops at once
  Escalation software(1);
  software.software_retrain();
  check(software.state() == 1, "software retrain needed");
  software.grant();
  software.done();
  check(software.count() == 0, "software retrain not counted");
  Escalation none(0);
  check(none.crossing() == Escalation::kStop && none.state() == 3, "limit 0 stops at once");
}

}  // namespace
}  // namespace pk

int main(int argc, char** argv) {
  for (int i = 1; i < argc; ++i) {
    if (std::strncmp(argv[i], "+code=", 6) == 0) pk::LineCode::set_path(argv[i] + 6);
  }
  try {
    const pk::LineCode& shared = pk::LineCode::shared();
    pk::test_house_table();
    pk::test_crc();
    pk::test_code_reader();
    pk::test_packing();
    pk::test_prbs();
    pk::test_channel_ideal(shared);
    pk::test_channel_slicer();
    pk::test_channel_settle(shared);
    pk::test_channel_eye(shared);
    pk::test_channel_drift(shared);
    pk::test_dram_read_write(shared);
    pk::test_round_trip(shared);
    pk::test_dram_training(shared);
    pk::test_dram_refresh(shared);
    pk::test_channel_pair_errors(shared);
    pk::test_monitor_quiet();
    pk::test_escalation_model();
  } catch (const std::exception& error) {
    std::printf("FAIL %s: exception %s\n", pk::group_name, error.what());
    ++pk::failures;
  }
  std::printf("models: %d checks, %d failed\n", pk::checks, pk::failures);
  return pk::failures == 0 ? 0 : 1;
}

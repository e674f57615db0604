// ============================================================================
// code.h : line code, burst CRC and ternary PRBS
// ============================================================================
// LineCode::shared() holds the pair table, CRC and EDC hold pattern read from
// pk_code.vh at run time (LineCode::set_path, else $PK_CODE_VH, else
// rtl/include/pk_code.vh). A lane word is 60 data bits in a uint64_t and a
// lane's symbols are 40 two-bit codes in a Symbols array, symbol 0 first.
// TernaryPrbs is one DRAM training generator.
#pragma once

#include <array>
#include <cstdint>
#include <string>

namespace pk {

// ----------------------------------------------------------------------------
// Sizes and symbol codes
// ----------------------------------------------------------------------------
constexpr int kDqLanes    = 16;
constexpr int kEdcLanes   = 2;
constexpr int kRxLanes    = 18;
constexpr int kTxLanes    = 16;
constexpr int kGroups     = 2;
constexpr int kGroupDq    = 8;
constexpr int kSyms       = 40;
constexpr int kPairs      = 20;
constexpr int kLaneBits   = 60;
constexpr int kGroupBits  = 480;
constexpr int kDataBits   = 960;
constexpr int kPiSteps    = 64;

constexpr uint8_t kSymNeg    = 0;  // 2'b00, level -1
constexpr uint8_t kSymZero   = 1;  // 2'b01, level 0
constexpr uint8_t kSymBubble = 2;  // 2'b10
constexpr uint8_t kSymPos    = 3;  // 2'b11, level +1

constexpr uint64_t kLaneMask = (uint64_t(1) << kLaneBits) - 1;

using Symbols = std::array<uint8_t, kSyms>;

// Level -1, 0, +1 to its code, and back. A bubble reads as level 0.
inline uint8_t level_code(int level) {
  return level < 0 ? kSymNeg : (level > 0 ? kSymPos : kSymZero);
}
inline int code_level(uint8_t code) {
  return code == kSymNeg ? -1 : (code == kSymPos ? 1 : 0);
}

// ----------------------------------------------------------------------------
// Packed bus access
// ----------------------------------------------------------------------------
// Words are little-endian uint32_t, as in a Verilated wide signal.
uint64_t get_bits(const uint32_t* words, int lsb, int width);
void set_bits(uint32_t* words, int lsb, int width, uint64_t value);

// Lane l of an 80-bit-per-lane symbol bus (afe_rx_sym, afe_tx_sym)
void unpack_symbols(const uint32_t* words, int lane, Symbols& symbols);
void pack_symbols(uint32_t* words, int lane, const Symbols& symbols);

// Lane p of a 960-bit lane-major data bus (dfi_wrdata, dfi_rddata)
inline uint64_t lane_word(const uint32_t* words, int lane) {
  return get_bits(words, kLaneBits * lane, kLaneBits);
}
inline void set_lane_word(uint32_t* words, int lane, uint64_t value) {
  set_bits(words, kLaneBits * lane, kLaneBits, value);
}

// ----------------------------------------------------------------------------
// Line code and CRC
// ----------------------------------------------------------------------------
class LineCode {
 public:
  // Loads and checks the include file, throws std::runtime_error on failure
  explicit LineCode(const std::string& path);
  LineCode() = default;
  void load(const std::string& path);

  static void set_path(const std::string& path);
  static std::string default_path();
  static const LineCode& shared();

  // Pair table, codes as (first, second)
  uint8_t pair_first(int value) const { return pairs_[value][0]; }
  uint8_t pair_second(int value) const { return pairs_[value][1]; }
  uint8_t illegal_first() const { return illegal_[0]; }
  uint8_t illegal_second() const { return illegal_[1]; }

  // Value of a received pair, or -1 for the illegal pair or a bubble
  int pair_value(uint8_t first, uint8_t second) const {
    return decode_[first & 3][second & 3];
  }

  void encode(uint64_t word, Symbols& symbols) const;

  // Bit k of illegal_pairs flags pair k, whose value decodes as 0
  uint64_t decode(const Symbols& symbols, uint32_t* illegal_pairs) const;

  int crc_width() const { return crc_width_; }
  uint32_t crc_poly() const { return crc_poly_; }
  uint32_t crc_init() const { return crc_init_; }
  uint64_t edc_hold() const { return edc_hold_; }

  // One bit-serial step of the burst CRC
  uint32_t crc_step(uint32_t reg, unsigned bit) const;

  // CRC of a byte group, lanes[0..7] being DQ lanes 8g to 8g+7, bit by bit
  // as written and by bytes through tables built from crc_step
  uint32_t crc_group_serial(const uint64_t* lanes) const;
  uint32_t crc_group(const uint64_t* lanes) const;

  // EDC word of a byte group: CRC below the upper hold bits
  uint64_t edc_word(const uint64_t* lanes) const;

  std::string path() const { return path_; }

 private:
  uint8_t pairs_[8][2] = {};
  uint8_t illegal_[2] = {};
  int8_t decode_[4][4] = {};
  int crc_width_ = 0;
  uint32_t crc_poly_ = 0;
  uint32_t crc_init_ = 0;
  uint32_t crc_mask_ = 0;
  uint64_t edc_hold_ = 0;
  uint32_t crc_register_[4][256] = {};
  uint32_t crc_data_[256] = {};
  std::string path_;
};

// ----------------------------------------------------------------------------
// Ternary PRBS, s(t) = s(t-3) + s(t-8) mod 3
// ----------------------------------------------------------------------------
// Trits 0, 1, 2 are levels -1, 0, +1. After load_seed the next trit is s(8).
class TernaryPrbs {
 public:
  static constexpr int kPeriod = 6560;

  void load_seed(uint16_t seed);
  uint8_t next();
  void advance(uint8_t* trits, int count);
  void advance40(uint8_t trits[kSyms]) { advance(trits, kSyms); }

  // s(t-8) .. s(t-1), oldest first
  std::array<uint8_t, 8> state() const;

 private:
  uint8_t history_[8] = {};
  int head_ = 0;
};

inline int trit_level(uint8_t trit) { return int(trit) - 1; }

}  // namespace pk

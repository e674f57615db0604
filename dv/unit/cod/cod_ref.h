// ============================================================================
// cod_ref.h : line code and burst CRC reference
// ============================================================================

#ifndef COD_REF_H
#define COD_REF_H

#include <cstdint>
#include <string>
#include <vector>

// ----------------------------------------------------------------------------
// Sizes
// ----------------------------------------------------------------------------
constexpr int kDqLanes    = 16;
constexpr int kEdcLanes   = 2;
constexpr int kRxLanes    = 18;
constexpr int kGroups     = 2;
constexpr int kGroupLanes = 8;
constexpr int kSyms       = 40;
constexpr int kPairs      = 20;
constexpr int kLaneBits   = 60;
constexpr int kGroupBits  = 480;

// Symbol codes, upper slicer bit over lower
constexpr int kNeg    = 0;
constexpr int kZero   = 1;
constexpr int kPos    = 3;
constexpr int kBubble = 2;

// One lane word, symbol i in sym[i]
struct LaneSyms {
  uint8_t sym[kSyms];
};

// ----------------------------------------------------------------------------
// Code definition, read from the include file
// ----------------------------------------------------------------------------
class CodeRef {
 public:
  bool load(const std::string& path, std::string* error);

  // Pair of value v as (first, second) symbol codes
  int first(int value) const { return first_[value]; }
  int second(int value) const { return second_[value]; }
  int illegal_first() const { return illegal_first_; }
  int illegal_second() const { return illegal_second_; }
  int crc_width() const { return crc_width_; }

  // Line code
  LaneSyms encode(uint64_t word) const;
  bool pair_illegal(int first, int second) const;
  int pair_value(int first, int second) const;  // 0 for an illegal pair
  uint64_t decode(const LaneSyms& syms, int* illegal_count) const;

  // Burst CRC of byte group g over a burst of 16 lane words
  uint32_t crc(const uint64_t* lanes, int group) const;
  uint64_t edc_word(uint32_t crc) const;

 private:
  int first_[8] = {};
  int second_[8] = {};
  int illegal_first_ = 0;
  int illegal_second_ = 0;
  int crc_width_ = 0;
  uint32_t poly_ = 0;
  uint32_t init_ = 0;
  uint64_t hold_ = 0;
};

#endif

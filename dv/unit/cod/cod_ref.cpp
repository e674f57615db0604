// ============================================================================
// cod_ref.cpp : line code and burst CRC reference
// ============================================================================

#include "cod_ref.h"

#include <fstream>
#include <map>
#include <regex>
#include <sstream>

namespace {

std::string strip_comments(const std::string& text) {
  std::string out;
  std::istringstream in(text);
  std::string line;
  while (std::getline(in, line)) {
    size_t cut = line.find("//");
    if (cut != std::string::npos) line.erase(cut);
    out += line + "\n";
  }
  return out;
}

bool parse_hex(const std::string& text, uint64_t* value) {
  std::string digits;
  for (char c : text) {
    if (c != '_') digits += c;
  }
  if (digits.empty()) return false;
  *value = std::stoull(digits, nullptr, 16);
  return true;
}

int sym_code(const std::string& bits) { return ((bits[0] - '0') << 1) | (bits[1] - '0'); }

}  // namespace

// ----------------------------------------------------------------------------
// Include file
// ----------------------------------------------------------------------------
bool CodeRef::load(const std::string& path, std::string* error) {
  std::ifstream file(path);
  if (!file) {
    *error = "cannot open " + path;
    return false;
  }
  std::stringstream buffer;
  buffer << file.rdbuf();
  const std::string text = strip_comments(buffer.str());

  // Named pairs, written {second, first}
  std::map<std::string, std::pair<int, int>> pairs;
  std::regex pair_re(
      R"(localparam\s*\[3:0\]\s*(PK_PAIR_\w+)\s*=\s*)"
      R"(\{\s*2'b([01]{2})\s*,\s*2'b([01]{2})\s*\})");
  for (std::sregex_iterator it(text.begin(), text.end(), pair_re), end; it != end; ++it) {
    pairs[(*it)[1]] = {sym_code((*it)[3]), sym_code((*it)[2])};
  }

  // Table order, entry 7 first
  std::smatch match;
  std::regex table_re(R"(PK_PAIR_TABLE\s*=\s*\{([^}]*)\})");
  if (!std::regex_search(text, match, table_re)) {
    *error = "no PK_PAIR_TABLE";
    return false;
  }
  std::vector<std::string> names;
  std::string body = match[1];
  std::regex name_re(R"(PK_PAIR_\w+)");
  for (std::sregex_iterator it(body.begin(), body.end(), name_re), end; it != end; ++it) {
    names.push_back((*it)[0]);
  }
  if (names.size() != 8) {
    *error = "PK_PAIR_TABLE does not name 8 pairs";
    return false;
  }
  for (int index = 0; index < 8; index++) {
    const std::string& name = names[7 - index];
    if (!pairs.count(name)) {
      *error = "no value for " + name;
      return false;
    }
    first_[index] = pairs[name].first;
    second_[index] = pairs[name].second;
  }
  if (!pairs.count("PK_PAIR_ILLEGAL")) {
    *error = "no PK_PAIR_ILLEGAL";
    return false;
  }
  illegal_first_ = pairs["PK_PAIR_ILLEGAL"].first;
  illegal_second_ = pairs["PK_PAIR_ILLEGAL"].second;

  // CRC and hold pattern
  std::regex width_re(R"(PK_CRC_W\s*=\s*(\d+))");
  std::regex poly_re(R"(PK_CRC_POLY\s*=\s*\d+'h([0-9A-Fa-f_]+))");
  std::regex init_re(R"(PK_CRC_INIT\s*=\s*\d+'h([0-9A-Fa-f_]+))");
  std::regex hold_re(R"(PK_EDC_HOLD\s*=\s*\d+'h([0-9A-Fa-f_]+))");
  uint64_t value = 0;
  if (!std::regex_search(text, match, width_re)) {
    *error = "no PK_CRC_W";
    return false;
  }
  crc_width_ = std::stoi(match[1]);
  if (!std::regex_search(text, match, poly_re) || !parse_hex(match[1], &value)) {
    *error = "no PK_CRC_POLY";
    return false;
  }
  poly_ = static_cast<uint32_t>(value);
  if (!std::regex_search(text, match, init_re) || !parse_hex(match[1], &value)) {
    *error = "no PK_CRC_INIT";
    return false;
  }
  init_ = static_cast<uint32_t>(value);
  if (!std::regex_search(text, match, hold_re) || !parse_hex(match[1], &hold_)) {
    *error = "no PK_EDC_HOLD";
    return false;
  }
  if (crc_width_ < 2 || crc_width_ > 32) {
    *error = "CRC width out of range";
    return false;
  }
  return true;
}

// ----------------------------------------------------------------------------
// Line code
// ----------------------------------------------------------------------------
// Pair k carries bits 3k+2..3k and is symbols 2k (first) and 2k+1.
LaneSyms CodeRef::encode(uint64_t word) const {
  LaneSyms out;
  for (int pair = 0; pair < kPairs; pair++) {
    int value = static_cast<int>((word >> (3 * pair)) & 7);
    out.sym[2 * pair] = static_cast<uint8_t>(first_[value]);
    out.sym[2 * pair + 1] = static_cast<uint8_t>(second_[value]);
  }
  return out;
}

bool CodeRef::pair_illegal(int first, int second) const {
  if (first == kBubble || second == kBubble) return true;
  return first == illegal_first_ && second == illegal_second_;
}

int CodeRef::pair_value(int first, int second) const {
  if (pair_illegal(first, second)) return 0;
  for (int value = 0; value < 8; value++) {
    if (first_[value] == first && second_[value] == second) return value;
  }
  return -1;
}

uint64_t CodeRef::decode(const LaneSyms& syms, int* illegal_count) const {
  uint64_t word = 0;
  int count = 0;
  for (int pair = 0; pair < kPairs; pair++) {
    int first = syms.sym[2 * pair];
    int second = syms.sym[2 * pair + 1];
    if (pair_illegal(first, second)) count++;
    int value = pair_value(first, second);
    if (value < 0) value = 0;
    word |= static_cast<uint64_t>(value) << (3 * pair);
  }
  if (illegal_count) *illegal_count = count;
  return word;
}

// ----------------------------------------------------------------------------
// CRC, one data bit a step
// ----------------------------------------------------------------------------
uint32_t CodeRef::crc(const uint64_t* lanes, int group) const {
  const uint32_t mask = crc_width_ == 32 ? 0xFFFFFFFFu : ((1u << crc_width_) - 1);
  uint32_t reg = init_ & mask;
  for (int step = 0; step < kGroupBits; step++) {
    int bit_index = group * kGroupBits + step;
    int data = static_cast<int>((lanes[bit_index / kLaneBits] >> (bit_index % kLaneBits)) & 1);
    int feedback = static_cast<int>((reg >> (crc_width_ - 1)) & 1) ^ data;
    reg = (reg << 1) & mask;
    if (feedback) reg ^= poly_ & mask;
  }
  return reg;
}

uint64_t CodeRef::edc_word(uint32_t crc) const {
  const uint64_t low = (1ull << crc_width_) - 1;
  const uint64_t word_mask = (1ull << kLaneBits) - 1;
  return ((hold_ & ~low) | crc) & word_mask;
}

// ============================================================================
// code.cpp : line code, burst CRC and ternary PRBS
// ============================================================================
#include "code.h"

#include <cctype>
#include <cstdlib>
#include <fstream>
#include <map>
#include <memory>
#include <sstream>
#include <stdexcept>

namespace pk {

// ----------------------------------------------------------------------------
// Packed bus access
// ----------------------------------------------------------------------------
uint64_t get_bits(const uint32_t* words, int lsb, int width) {
  uint64_t value = 0;
  int done = 0;
  while (done < width) {
    int bit = lsb + done;
    int offset = bit & 31;
    int take = 32 - offset;
    if (take > width - done) take = width - done;
    uint64_t chunk = (uint64_t(words[bit >> 5]) >> offset) &
                     ((uint64_t(1) << take) - 1);
    value |= chunk << done;
    done += take;
  }
  return value;
}

void set_bits(uint32_t* words, int lsb, int width, uint64_t value) {
  int done = 0;
  while (done < width) {
    int bit = lsb + done;
    int offset = bit & 31;
    int take = 32 - offset;
    if (take > width - done) take = width - done;
    uint32_t mask = uint32_t(((uint64_t(1) << take) - 1) << offset);
    uint32_t chunk = uint32_t(((value >> done) << offset) & mask);
    words[bit >> 5] = (words[bit >> 5] & ~mask) | chunk;
    done += take;
  }
}

void unpack_symbols(const uint32_t* words, int lane, Symbols& symbols) {
  uint64_t low = get_bits(words, 80 * lane, 64);
  uint64_t high = get_bits(words, 80 * lane + 64, 16);
  for (int i = 0; i < 32; ++i) symbols[i] = uint8_t((low >> (2 * i)) & 3);
  for (int i = 32; i < kSyms; ++i)
    symbols[i] = uint8_t((high >> (2 * (i - 32))) & 3);
}

void pack_symbols(uint32_t* words, int lane, const Symbols& symbols) {
  uint64_t low = 0;
  uint64_t high = 0;
  for (int i = 0; i < 32; ++i) low |= uint64_t(symbols[i] & 3) << (2 * i);
  for (int i = 32; i < kSyms; ++i)
    high |= uint64_t(symbols[i] & 3) << (2 * (i - 32));
  set_bits(words, 80 * lane, 64, low);
  set_bits(words, 80 * lane + 64, 16, high);
}

// ----------------------------------------------------------------------------
// Localparam reader
// ----------------------------------------------------------------------------
// Reads the constant expressions that an include file of this kind uses:
// sized and plain numbers, names defined earlier, concatenation, replication,
// part selects, parentheses and the usual bitwise and arithmetic operators.
namespace {

struct Value {
  uint64_t bits = 0;
  int width = 32;
};

uint64_t width_mask(int width) {
  return width >= 64 ? ~uint64_t(0) : ((uint64_t(1) << width) - 1);
}

class ParamReader {
 public:
  ParamReader(const std::string& text, const std::string& name)
      : name_(name) {
    strip(text);
    // Symbol codes of the interface specification, for tables that use them
    params_["PK_SYM_NEG"] = {0, 2};
    params_["PK_SYM_ZERO"] = {1, 2};
    params_["PK_SYM_POS"] = {3, 2};
    params_["PK_SYM_BUBBLE"] = {2, 2};
  }

  std::map<std::string, Value> run() {
    while (true) {
      std::string word = next_word();
      if (word.empty()) break;
      if (word == "localparam" || word == "parameter") declaration();
    }
    return params_;
  }

 private:
  [[noreturn]] void fail(const std::string& what) const {
    std::ostringstream message;
    message << name_ << ": " << what << " near offset " << pos_;
    throw std::runtime_error(message.str());
  }

  void strip(const std::string& text) {
    size_t i = 0;
    while (i < text.size()) {
      if (text.compare(i, 2, "//") == 0) {
        while (i < text.size() && text[i] != '\n') ++i;
      } else if (text.compare(i, 2, "/*") == 0) {
        size_t end = text.find("*/", i + 2);
        i = end == std::string::npos ? text.size() : end + 2;
        text_ += ' ';
      } else if (text[i] == '`') {
        while (i < text.size() && text[i] != '\n') ++i;
      } else {
        text_ += text[i++];
      }
    }
  }

  void skip_space() {
    while (pos_ < text_.size() && std::isspace((unsigned char)text_[pos_]))
      ++pos_;
  }

  static bool word_char(char c) {
    return std::isalnum((unsigned char)c) || c == '_' || c == '$';
  }

  std::string next_word() {
    while (pos_ < text_.size()) {
      skip_space();
      if (pos_ >= text_.size()) break;
      if (word_char(text_[pos_]) && !std::isdigit((unsigned char)text_[pos_]))
        return identifier();
      ++pos_;
    }
    return "";
  }

  std::string identifier() {
    skip_space();
    size_t start = pos_;
    while (pos_ < text_.size() && word_char(text_[pos_])) ++pos_;
    return text_.substr(start, pos_ - start);
  }

  bool accept(const char* token) {
    skip_space();
    size_t length = std::char_traits<char>::length(token);
    if (text_.compare(pos_, length, token) == 0) {
      pos_ += length;
      return true;
    }
    return false;
  }

  void expect(const char* token) {
    if (!accept(token)) fail(std::string("expected '") + token + "'");
  }

  char peek() {
    skip_space();
    return pos_ < text_.size() ? text_[pos_] : '\0';
  }

  // localparam [type] [range] NAME = expr {, NAME = expr} ;
  void declaration() {
    int width = -1;
    while (true) {
      size_t mark = pos_;
      std::string word = identifier();
      if (word == "integer") {
        width = 32;
      } else if (word == "signed" || word == "unsigned" || word == "logic" ||
                 word == "bit" || word == "reg" || word == "wire") {
      } else {
        pos_ = mark;
        break;
      }
    }
    if (accept("[")) {
      int64_t msb = int64_t(expression().bits);
      expect(":");
      int64_t lsb = int64_t(expression().bits);
      expect("]");
      width = int(msb - lsb + 1);
      if (width < 1 || width > 64) fail("unsupported parameter width");
    }
    while (true) {
      std::string name = identifier();
      if (name.empty()) fail("expected a parameter name");
      expect("=");
      Value value = expression();
      if (width > 0) value = {value.bits & width_mask(width), width};
      params_[name] = value;
      if (accept(",")) continue;
      expect(";");
      break;
    }
  }

  Value expression() { return binary(0); }

  static int precedence(const std::string& op) {
    if (op == "|") return 1;
    if (op == "^") return 2;
    if (op == "&") return 3;
    if (op == "<<" || op == ">>") return 4;
    if (op == "+" || op == "-") return 5;
    if (op == "*") return 6;
    return -1;
  }

  std::string peek_operator() {
    skip_space();
    static const char* ops[] = {"<<", ">>", "|", "^", "&", "+", "-", "*"};
    for (const char* op : ops) {
      if (text_.compare(pos_, std::char_traits<char>::length(op), op) == 0)
        return op;
    }
    return "";
  }

  Value binary(int min_precedence) {
    Value left = unary();
    while (true) {
      std::string op = peek_operator();
      int level = precedence(op);
      if (level < 0 || level < min_precedence) break;
      pos_ += op.size();
      Value right = binary(level + 1);
      int width = left.width > right.width ? left.width : right.width;
      uint64_t bits = 0;
      if (op == "|") bits = left.bits | right.bits;
      else if (op == "^") bits = left.bits ^ right.bits;
      else if (op == "&") bits = left.bits & right.bits;
      else if (op == "<<") { bits = right.bits >= 64 ? 0 : left.bits << right.bits; width = left.width; }
      else if (op == ">>") { bits = right.bits >= 64 ? 0 : left.bits >> right.bits; width = left.width; }
      else if (op == "+") bits = left.bits + right.bits;
      else if (op == "-") bits = left.bits - right.bits;
      else if (op == "*") bits = left.bits * right.bits;
      left = {bits & width_mask(width), width};
    }
    return left;
  }

  Value unary() {
    if (accept("~")) {
      Value value = unary();
      return {~value.bits & width_mask(value.width), value.width};
    }
    if (accept("-")) {
      Value value = unary();
      return {(~value.bits + 1) & width_mask(value.width), value.width};
    }
    return primary();
  }

  Value primary() {
    char c = peek();
    if (c == '(') {
      ++pos_;
      Value value = expression();
      expect(")");
      return value;
    }
    if (c == '{') {
      ++pos_;
      Value first = expression();
      if (accept("{")) {
        Value inner = concatenation_tail(expression());
        expect("}");
        Value result{0, 0};
        for (uint64_t i = 0; i < first.bits; ++i) result = join(result, inner);
        return result;
      }
      return concatenation_tail(first);
    }
    if (std::isdigit((unsigned char)c) || c == '\'') return number();
    if (word_char(c)) {
      std::string name = identifier();
      auto found = params_.find(name);
      if (found == params_.end()) fail("unknown name " + name);
      Value value = found->second;
      if (accept("[")) {
        int64_t msb = int64_t(expression().bits);
        int64_t lsb = msb;
        if (accept(":")) lsb = int64_t(expression().bits);
        expect("]");
        int width = int(msb - lsb + 1);
        value = {(value.bits >> lsb) & width_mask(width), width};
      }
      return value;
    }
    fail("unexpected character");
  }

  Value concatenation_tail(Value first) {
    Value result = first;
    while (accept(",")) result = join(result, expression());
    expect("}");
    return result;
  }

  Value join(Value high, Value low) {
    int width = high.width + low.width;
    if (width > 64) fail("concatenation wider than 64 bits");
    uint64_t bits = (low.width >= 64 ? 0 : high.bits << low.width) | low.bits;
    return {bits & width_mask(width), width};
  }

  Value number() {
    skip_space();
    std::string size;
    while (pos_ < text_.size() &&
           (std::isdigit((unsigned char)text_[pos_]) || text_[pos_] == '_'))
      size += text_[pos_++];
    skip_space();
    if (pos_ >= text_.size() || text_[pos_] != '\'') {
      return {std::strtoull(digits(size).c_str(), nullptr, 10) & 0xFFFFFFFFull,
              32};
    }
    ++pos_;
    if (pos_ < text_.size() && (text_[pos_] == 's' || text_[pos_] == 'S'))
      ++pos_;
    char base = char(std::tolower((unsigned char)text_[pos_++]));
    int radix = base == 'b' ? 2 : base == 'o' ? 8 : base == 'd' ? 10 : 16;
    if (base != 'b' && base != 'o' && base != 'd' && base != 'h')
      fail("bad number base");
    skip_space();
    std::string body;
    while (pos_ < text_.size() &&
           (std::isxdigit((unsigned char)text_[pos_]) || text_[pos_] == '_' ||
            std::tolower((unsigned char)text_[pos_]) == 'x' ||
            std::tolower((unsigned char)text_[pos_]) == 'z'))
      body += text_[pos_++];
    body = digits(body);
    for (char d : body) {
      if (d == 'x' || d == 'X' || d == 'z' || d == 'Z')
        fail("x or z digit in a code constant");
    }
    uint64_t bits = 0;
    for (char d : body) {
      int digit = std::isdigit((unsigned char)d)
                      ? d - '0'
                      : std::tolower((unsigned char)d) - 'a' + 10;
      if (digit >= radix) fail("digit out of range for its base");
      bits = bits * uint64_t(radix) + uint64_t(digit);
    }
    int width = size.empty() ? 32 : std::atoi(digits(size).c_str());
    if (width < 1 || width > 64) fail("unsupported literal width");
    return {bits & width_mask(width), width};
  }

  static std::string digits(const std::string& text) {
    std::string out;
    for (char c : text)
      if (c != '_') out += c;
    return out;
  }

  std::string name_;
  std::string text_;
  size_t pos_ = 0;
  std::map<std::string, Value> params_;
};

std::string& path_override() {
  static std::string path;
  return path;
}

}  // namespace

// ----------------------------------------------------------------------------
// Line code
// ----------------------------------------------------------------------------
LineCode::LineCode(const std::string& path) { load(path); }

void LineCode::load(const std::string& path) {
  std::ifstream file(path);
  if (!file) throw std::runtime_error("cannot open code include " + path);
  std::stringstream text;
  text << file.rdbuf();
  std::map<std::string, Value> params = ParamReader(text.str(), path).run();

  auto get = [&](const char* name) -> Value {
    auto found = params.find(name);
    if (found == params.end())
      throw std::runtime_error(path + ": " + name + " is not defined");
    return found->second;
  };

  // Pair table, entry v at [4v+3:4v] as {second, first}
  uint64_t table = get("PK_PAIR_TABLE").bits;
  uint64_t illegal = get("PK_PAIR_ILLEGAL").bits;
  for (int v = 0; v < 8; ++v) {
    pairs_[v][0] = uint8_t((table >> (4 * v)) & 3);
    pairs_[v][1] = uint8_t((table >> (4 * v + 2)) & 3);
  }
  illegal_[0] = uint8_t(illegal & 3);
  illegal_[1] = uint8_t((illegal >> 2) & 3);

  // Eight pairs and the illegal one must cover the nine bubble-free pairs
  for (auto& row : decode_)
    for (auto& entry : row) entry = -1;
  bool seen[4][4] = {};
  for (int v = 0; v <= 8; ++v) {
    uint8_t first = v < 8 ? pairs_[v][0] : illegal_[0];
    uint8_t second = v < 8 ? pairs_[v][1] : illegal_[1];
    if (first == kSymBubble || second == kSymBubble)
      throw std::runtime_error(path + ": a pair holds a bubble");
    if (seen[first][second])
      throw std::runtime_error(path + ": pair table entries repeat");
    seen[first][second] = true;
    if (v < 8) decode_[first][second] = int8_t(v);
  }

  crc_width_ = int(get("PK_CRC_W").bits);
  if (crc_width_ < 1 || crc_width_ > 32 || crc_width_ > kLaneBits)
    throw std::runtime_error(path + ": unsupported PK_CRC_W");
  crc_mask_ = uint32_t(width_mask(crc_width_));
  crc_poly_ = uint32_t(get("PK_CRC_POLY").bits) & crc_mask_;
  crc_init_ = uint32_t(get("PK_CRC_INIT").bits) & crc_mask_;
  edc_hold_ = get("PK_EDC_HOLD").bits & kLaneMask;
  path_ = path;

  for (int value = 0; value < 256; ++value) {
    uint32_t reg = 0;
    for (int bit = 0; bit < 8; ++bit) reg = crc_step(reg, unsigned(value >> bit) & 1);
    crc_data_[value] = reg;
    for (int part = 0; part < 4; ++part) {
      reg = uint32_t(uint64_t(value) << (8 * part)) & crc_mask_;
      for (int bit = 0; bit < 8; ++bit) reg = crc_step(reg, 0);
      crc_register_[part][value] = reg;
    }
  }
}

void LineCode::set_path(const std::string& path) { path_override() = path; }

std::string LineCode::default_path() {
  if (!path_override().empty()) return path_override();
  const char* env = std::getenv("PK_CODE_VH");
  if (env && *env) return env;
  return "rtl/include/pk_code.vh";
}

// The table is loaded on first use and again only after set_path
const LineCode& LineCode::shared() {
  static std::unique_ptr<LineCode> code;
  static std::string loaded_override;
  if (!code || loaded_override != path_override()) {
    code.reset(new LineCode(default_path()));
    loaded_override = path_override();
  }
  return *code;
}

void LineCode::encode(uint64_t word, Symbols& symbols) const {
  for (int k = 0; k < kPairs; ++k) {
    int value = int((word >> (3 * k)) & 7);
    symbols[2 * k] = pairs_[value][0];
    symbols[2 * k + 1] = pairs_[value][1];
  }
}

uint64_t LineCode::decode(const Symbols& symbols,
                          uint32_t* illegal_pairs) const {
  uint64_t word = 0;
  uint32_t flags = 0;
  for (int k = 0; k < kPairs; ++k) {
    int value = decode_[symbols[2 * k] & 3][symbols[2 * k + 1] & 3];
    if (value < 0) {
      flags |= uint32_t(1) << k;
      value = 0;
    }
    word |= uint64_t(value) << (3 * k);
  }
  if (illegal_pairs) *illegal_pairs = flags;
  return word;
}

uint32_t LineCode::crc_step(uint32_t reg, unsigned bit) const {
  unsigned feedback = ((reg >> (crc_width_ - 1)) & 1u) ^ (bit & 1u);
  reg = (reg << 1) & crc_mask_;
  if (feedback) reg ^= crc_poly_;
  return reg;
}

uint32_t LineCode::crc_group_serial(const uint64_t* lanes) const {
  uint32_t reg = crc_init_;
  for (int lane = 0; lane < kGroupDq; ++lane) {
    for (int bit = 0; bit < kLaneBits; ++bit)
      reg = crc_step(reg, unsigned((lanes[lane] >> bit) & 1));
  }
  return reg;
}

// Eight steps are linear in the register and the data, so a byte of data is
// one lookup per register byte plus one for the data, bit 0 fed first.
uint32_t LineCode::crc_group(const uint64_t* lanes) const {
  uint32_t reg = crc_init_;
  uint64_t pending = 0;
  int count = 0;
  for (int half = 0; half < 2 * kGroupDq; ++half) {
    uint64_t bits = (lanes[half / 2] >> (30 * (half & 1))) & 0x3FFFFFFF;
    pending |= bits << count;
    count += 30;
    while (count >= 8) {
      unsigned byte = unsigned(pending & 0xFF);
      reg = crc_register_[0][reg & 0xFF] ^ crc_register_[1][(reg >> 8) & 0xFF] ^
            crc_register_[2][(reg >> 16) & 0xFF] ^ crc_register_[3][reg >> 24] ^
            crc_data_[byte];
      pending >>= 8;
      count -= 8;
    }
  }
  return reg;
}

uint64_t LineCode::edc_word(const uint64_t* lanes) const {
  uint64_t crc_field = width_mask(crc_width_);
  return ((edc_hold_ & ~crc_field) | crc_group(lanes)) & kLaneMask;
}

// ----------------------------------------------------------------------------
// Ternary PRBS
// ----------------------------------------------------------------------------
void TernaryPrbs::load_seed(uint16_t seed) {
  for (int i = 0; i < 8; ++i) {
    uint8_t field = uint8_t((seed >> (2 * i)) & 3);
    history_[i] = field == 3 ? 0 : field;
  }
  head_ = 0;
}

uint8_t TernaryPrbs::next() {
  uint8_t trit = uint8_t((history_[(head_ + 5) & 7] + history_[head_]) % 3);
  history_[head_] = trit;
  head_ = (head_ + 1) & 7;
  return trit;
}

void TernaryPrbs::advance(uint8_t* trits, int count) {
  for (int i = 0; i < count; ++i) {
    uint8_t trit = next();
    if (trits) trits[i] = trit;
  }
}

std::array<uint8_t, 8> TernaryPrbs::state() const {
  std::array<uint8_t, 8> out;
  for (int i = 0; i < 8; ++i) out[i] = history_[(head_ + i) & 7];
  return out;
}

}  // namespace pk

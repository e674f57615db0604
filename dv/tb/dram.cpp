// ============================================================================
// dram.cpp : DRAM model behind the command port
// ============================================================================
#include "dram.h"

#include <sstream>

namespace pk {

const char* dram_error_name(DramError kind) {
  switch (kind) {
    case DramError::RefreshInterval: return "refresh interval";
    case DramError::ReadInRefresh: return "RD during refresh";
    case DramError::WriteInRefresh: return "WR during refresh";
    case DramError::RefreshInRefresh: return "REF during refresh";
    case DramError::ModeValue: return "mode value";
    case DramError::EdcCollision: return "EDC collision";
    case DramError::DqConflict: return "DQ conflict";
  }
  return "unknown";
}

Dram::Dram(Channel& channel, const LineCode& code, const DramConfig& config)
    : channel_(channel), code_(code), config_(config) {
  reset();
}

// ----------------------------------------------------------------------------
// State
// ----------------------------------------------------------------------------
void Dram::reset() {
  for (uint16_t& value : mode_) value = 0;
  mode_[kMrRl] = 8;
  mode_[kMrWl] = 2;
  mode_[kMrWcrcl] = 4;
  for (TernaryPrbs& prbs : lane_prbs_) prbs.load_seed(0);
  aggressor_prbs_.load_seed(0);
  fifo_.clear();
  pending_.clear();
  first_command_ = -1;
  last_refresh_ = -1;
  refresh_end_ = 0;
  interval_flagged_ = false;
}

void Dram::set_refresh(int trefi, int trfc) {
  config_.trefi = trefi;
  config_.trfc = trfc;
}

void Dram::error(int64_t clock, DramError kind, const std::string& text) {
  DramEvent event{clock, kind, text};
  errors_.push_back(event);
  if (on_error) on_error(event);
}

std::vector<int64_t> Dram::refresh_clocks() const {
  std::vector<int64_t> clocks;
  for (const DramCommand& command : commands_)
    if (command.op == kOpRef) clocks.push_back(command.clock);
  return clocks;
}

// Unwritten bursts read a fixed hash of address and lane
uint64_t Dram::fill_word(uint32_t addr, int lane) const {
  uint64_t z = config_.fill_seed ^ (uint64_t(addr) << 5) ^ uint64_t(lane);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  z ^= z >> 31;
  return z & kLaneMask;
}

Burst Dram::read_memory(uint32_t addr) const {
  auto found = memory_.find(addr);
  if (found != memory_.end()) return found->second;
  Burst data;
  for (int lane = 0; lane < kDqLanes; ++lane) data[lane] = fill_word(addr, lane);
  return data;
}

// ----------------------------------------------------------------------------
// Command port
// ----------------------------------------------------------------------------
void Dram::clock(int64_t clock, bool valid, int op, uint32_t addr) {
  // Refresh interval, counted from the first command
  if (config_.check_refresh && first_command_ >= 0 && !interval_flagged_) {
    int64_t base = last_refresh_ >= 0 ? last_refresh_ : first_command_;
    bool refresh_now = valid && op == kOpRef;
    int64_t limit = config_.refresh_limit > 0 ? int64_t(config_.refresh_limit)
                                              : 2 * int64_t(config_.trefi);
    if (clock > base + limit && !refresh_now) {
      std::ostringstream text;
      text << "no REF since clock " << base << " (limit " << limit
           << " clocks)";
      error(clock, DramError::RefreshInterval, text.str());
      interval_flagged_ = true;
    }
  }

  // Writes whose last sample has been launched
  for (size_t i = 0; i < pending_.size();) {
    if (pending_[i].clock + pending_[i].wl <= clock) {
      PendingWrite write = pending_[i];
      pending_.erase(pending_.begin() + long(i));
      finish_write(write);
    } else {
      ++i;
    }
  }

  if (!valid || op <= kOpNop || op > kOpWrtr) return;
  commands_.push_back({clock, op, addr});
  if (first_command_ < 0) first_command_ = clock;
  bool busy = refreshing(clock);

  switch (op) {
    case kOpRd:
      if (busy) error(clock, DramError::ReadInRefresh, "RD before tRFC ended");
      start_read(clock, op, addr);
      break;
    case kOpWr:
      if (busy) error(clock, DramError::WriteInRefresh, "WR before tRFC ended");
      pending_.push_back({clock, op, addr, wl(), wcrcl()});
      break;
    case kOpRef:
      if (busy) error(clock, DramError::RefreshInRefresh, "REF before tRFC ended");
      last_refresh_ = clock;
      refresh_end_ = clock + config_.trfc;
      interval_flagged_ = false;
      break;
    case kOpMrw:
      mode_write(clock, addr);
      break;
    case kOpRdtr:
      start_read(clock, op, addr);
      break;
    case kOpWrtr:
      pending_.push_back({clock, op, addr, wl(), wcrcl()});
      break;
    default:
      break;
  }
}

void Dram::mode_write(int64_t clock, uint32_t payload) {
  int address = int((payload >> 16) & 0xFF);
  uint16_t data = uint16_t(payload & 0xFFFF);
  auto ranged = [&](int low, int high) {
    if (data >= low && data <= high) {
      mode_[address] = data;
      return;
    }
    std::ostringstream text;
    text << "MR" << address << " value " << data << " outside " << low
         << " to " << high;
    error(clock, DramError::ModeValue, text.str());
  };

  if (address == kMrRl) {
    ranged(4, 16);
  } else if (address == kMrWl || address == kMrWcrcl) {
    ranged(1, 8);
  } else if (address == kMrTrain || (address >= kMrFixed0 && address < kMrFixed0 + 5)) {
    mode_[address] = data;
  } else if (address == kMrAggSeed) {
    mode_[address] = data;
    aggressor_prbs_.load_seed(data);
  } else if (address >= kMrSource0 && address < kMrSource0 + kRxLanes) {
    mode_[address] = data;
  } else if (address >= kMrSeed0 && address < kMrSeed0 + kRxLanes) {
    mode_[address] = data;
    lane_prbs_[address - kMrSeed0].load_seed(data);
  }
}

// ----------------------------------------------------------------------------
// Training source
// ----------------------------------------------------------------------------
void Dram::pattern_symbols(int lane, const uint8_t* own,
                           const uint8_t* aggressor, Symbols& symbols) const {
  uint16_t source = mode_[kMrSource0 + lane];
  int kind = source & 3;
  uint8_t constant = uint8_t((source >> 2) & 3);
  bool invert = (source >> 4) & 1;
  for (int j = 0; j < kSyms; ++j) {
    int level;
    switch (kind) {
      case 0: level = trit_level(own[j]); break;
      case 1: level = trit_level(aggressor[j]); break;
      case 2:
        level = code_level(uint8_t((mode_[kMrFixed0 + j / 8] >> (2 * (j % 8))) & 3));
        break;
      default: level = code_level(constant); break;
    }
    symbols[j] = level_code(invert ? -level : level);
  }
}

// ----------------------------------------------------------------------------
// Read bursts
// ----------------------------------------------------------------------------
void Dram::start_read(int64_t clock, int op, uint32_t addr) {
  DramReadRecord record{};
  record.clock = clock;
  record.op = op;
  record.addr = addr;
  record.first_ui = 40 * (clock + rl());
  record.lanes_driven = (1u << kRxLanes) - 1;

  if (op == kOpRd) {
    Burst data = read_memory(addr);
    for (int lane = 0; lane < kDqLanes; ++lane)
      code_.encode(data[lane], record.symbols[lane]);
    for (int group = 0; group < kGroups; ++group)
      code_.encode(code_.edc_word(&data[kGroupDq * group]),
                   record.symbols[kDqLanes + group]);
  } else {
    // Every generator steps 40 trits, whatever its lane's source
    uint8_t own[kRxLanes][kSyms];
    uint8_t aggressor[kSyms];
    for (int lane = 0; lane < kRxLanes; ++lane) lane_prbs_[lane].advance40(own[lane]);
    aggressor_prbs_.advance40(aggressor);
    for (int lane = 0; lane < kRxLanes; ++lane)
      pattern_symbols(lane, own[lane], aggressor, record.symbols[lane]);
    if (fifo_mode()) {
      if (fifo_.empty()) {
        ++fifo_empty_pops_;
        for (int lane = 0; lane < kDqLanes; ++lane) record.symbols[lane].fill(kSymZero);
      } else {
        for (int lane = 0; lane < kDqLanes; ++lane) record.symbols[lane] = fifo_.front()[lane];
        fifo_.pop_front();
      }
    }
  }
  drive_burst(record);
}

// A read burst overrides a write CRC word on the EDC lanes, never the reverse
void Dram::drive_burst(DramReadRecord& record) {
  bool crc_word = record.op == kOpWr;
  bool collided = false;
  bool dq_collided = false;
  for (int lane = 0; lane < kRxLanes; ++lane) {
    if (!((record.lanes_driven >> lane) & 1)) continue;
    if (channel_.drive_burst(lane, record.first_ui, record.symbols[lane], crc_word)) {
      collided = true;
      if (lane < kDqLanes) dq_collided = true;
    }
  }
  if (collided) {
    std::ostringstream text;
    text << (crc_word ? "write CRC word" : "read burst") << " from clock "
         << record.clock << " meets a burst already driven at UI "
         << record.first_ui;
    error(record.clock, dq_collided ? DramError::DqConflict : DramError::EdcCollision,
          text.str());
  }
  if (on_read) on_read(record);
}

// ----------------------------------------------------------------------------
// Write bursts
// ----------------------------------------------------------------------------
void Dram::finish_write(const PendingWrite& write) {
  DramWriteRecord record{};
  record.clock = write.clock;
  record.op = write.op;
  record.addr = write.addr;
  bool conflict = false;

  for (int lane = 0; lane < kDqLanes; ++lane) {
    Symbols& symbols = record.symbols[lane];
    int64_t first = Channel::write_sample_ui(write.clock, write.wl, 0);
    int levels[kSyms];
    channel_.dram_sample_burst(lane, first, levels);
    if (channel_.driven_any(lane, first, kSyms)) conflict = true;
    for (int j = 0; j < kSyms; ++j) symbols[j] = level_code(levels[j]);
    record.data[lane] = code_.decode(symbols, &record.illegal_pairs[lane]);
    write_illegal_pairs_ += uint64_t(__builtin_popcount(record.illegal_pairs[lane]));
  }
  for (int group = 0; group < kGroups; ++group)
    record.edc[group] = code_.edc_word(&record.data[kGroupDq * group]);
  if (conflict) {
    std::ostringstream text;
    text << (write.op == kOpWr ? "WR" : "WRTR") << " from clock " << write.clock
         << " sampled while the DRAM drives a DQ lane";
    error(write.clock + write.wl, DramError::DqConflict, text.str());
  }

  if (write.op == kOpWr) {
    memory_[write.addr] = record.data;
    DramReadRecord crc{};
    crc.clock = write.clock;
    crc.op = kOpWr;
    crc.addr = write.addr;
    crc.first_ui = 40 * (write.clock + write.wl + write.wcrcl);
    crc.lanes_driven = 3u << kDqLanes;
    for (int group = 0; group < kGroups; ++group)
      code_.encode(record.edc[group], crc.symbols[kDqLanes + group]);
    drive_burst(crc);
  } else if (fifo_.size() < size_t(kFifoDepth)) {
    fifo_.push_back(record.symbols);
  } else {
    ++fifo_drops_;
  }
  if (on_write) on_write(record);
}

int Dram::count_commands(int op, int64_t from, int64_t to) const {
  int count = 0;
  for (const DramCommand& command : commands_) {
    if (command.op == op && command.clock > from && command.clock <= to) ++count;
  }
  return count;
}

}  // namespace pk

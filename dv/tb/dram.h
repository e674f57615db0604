// ============================================================================
// dram.h : DRAM model behind the command port
// ============================================================================
// Call clock(x, dram_cmd_valid, dram_cmd_op, dram_cmd_addr) every clock x,
// after Channel::tx_clock(x) and before Channel::rx_clock(x). Reads drive the
// RX channel ahead of time and writes are sampled from the TX channel in the
// clock of their last sample. Rule breaks go into errors() and on_error, and
// the harness fails a test on any it does not expect.
#pragma once

#include <array>
#include <deque>
#include <cstdint>
#include <functional>
#include <string>
#include <unordered_map>
#include <vector>

#include "channel.h"
#include "code.h"

namespace pk {

// ----------------------------------------------------------------------------
// Opcodes, mode registers and defaults
// ----------------------------------------------------------------------------
enum DramOp : int {
  kOpNop = 0,
  kOpRd = 1,
  kOpWr = 2,
  kOpRef = 3,
  kOpMrw = 4,
  kOpRdtr = 5,
  kOpWrtr = 6
};

constexpr int kMrRl       = 0;
constexpr int kMrWl       = 1;
constexpr int kMrWcrcl    = 2;
constexpr int kMrTrain    = 3;
constexpr int kMrFixed0   = 4;
constexpr int kMrAggSeed  = 9;
constexpr int kMrSource0  = 16;
constexpr int kMrSeed0    = 48;
constexpr int kFifoDepth  = 8;

inline uint32_t mrw_payload(int address, uint16_t data) {
  return (uint32_t(address & 0xFF) << 16) | data;
}

struct DramConfig {
  int      trefi         = 1024;
  int      trfc          = 160;
  bool     check_refresh = true;
  int      refresh_limit = 0;  // clocks allowed between REFs, 0 for 2 x tREFI
  uint64_t fill_seed     = 0x9E3779B97F4A7C15ull;  // unwritten contents
};

using Burst = std::array<uint64_t, kDqLanes>;  // lane-major, 60 bits a lane

// ----------------------------------------------------------------------------
// Records
// ----------------------------------------------------------------------------
enum class DramError {
  RefreshInterval,   // no REF within 2 x tREFI
  ReadInRefresh,
  WriteInRefresh,
  RefreshInRefresh,
  ModeValue,         // RL, WL or WCRCL out of range, old value kept
  EdcCollision,      // write CRC word meets a read burst, read burst wins
  DqConflict         // write sampled on a lane the DRAM drives
};

const char* dram_error_name(DramError kind);

struct DramEvent {
  int64_t     clock;
  DramError   kind;
  std::string text;
};

struct DramCommand {
  int64_t  clock;
  int      op;
  uint32_t addr;
};

// A burst driven toward the slice: RD, RDTR, or WR for a returned CRC word
struct DramReadRecord {
  int64_t  clock;          // command clock
  int      op;
  uint32_t addr;
  int64_t  first_ui;
  uint32_t lanes_driven;   // bit per RX lane
  std::array<Symbols, kRxLanes> symbols;
};

// A burst sampled from the slice: WR or WRTR
struct DramWriteRecord {
  int64_t  clock;          // command clock
  int      op;
  uint32_t addr;
  Burst    data;           // decoded, illegal pairs as 0
  std::array<Symbols, kDqLanes> symbols;
  std::array<uint32_t, kDqLanes> illegal_pairs;
  uint64_t edc[kGroups];
};

// ----------------------------------------------------------------------------
// DRAM
// ----------------------------------------------------------------------------
class Dram {
 public:
  Dram(Channel& channel, const LineCode& code = LineCode::shared(),
       const DramConfig& config = DramConfig());

  // Mode registers, FIFO, generators, refresh tracking and pending bursts
  // back to power-up. The memory is kept.
  void reset();
  void clear_memory() { memory_.clear(); }
  void set_refresh(int trefi, int trfc);
  void set_refresh_check(bool enable) { config_.check_refresh = enable; }
  void set_refresh_limit(int clocks) { config_.refresh_limit = clocks; }

  void clock(int64_t clock, bool valid, int op, uint32_t addr);

  // Mode registers
  uint16_t mode(int address) const { return mode_[address & 0xFF]; }
  int rl() const { return mode_[kMrRl]; }
  int wl() const { return mode_[kMrWl]; }
  int wcrcl() const { return mode_[kMrWcrcl]; }
  bool fifo_mode() const { return mode_[kMrTrain] & 1; }

  // Memory
  bool written(uint32_t addr) const { return memory_.count(addr) != 0; }
  Burst read_memory(uint32_t addr) const;
  void write_memory(uint32_t addr, const Burst& data) { memory_[addr] = data; }
  uint64_t fill_word(uint32_t addr, int lane) const;

  // Training source
  size_t fifo_size() const { return fifo_.size(); }
  const std::array<Symbols, kDqLanes>& fifo_entry(size_t index) const {
    return fifo_[index];
  }
  void pattern_symbols(int lane, const uint8_t* own, const uint8_t* aggressor,
                       Symbols& symbols) const;
  const TernaryPrbs& lane_prbs(int lane) const { return lane_prbs_[lane]; }
  const TernaryPrbs& aggressor_prbs() const { return aggressor_prbs_; }

  // Errors and logs
  const std::vector<DramEvent>& errors() const { return errors_; }
  void clear_errors() { errors_.clear(); }
  const std::vector<DramCommand>& commands() const { return commands_; }
  // Commands of one op in the DRAM clocks (from, to]
  int count_commands(int op, int64_t from, int64_t to) const;
  std::vector<int64_t> refresh_clocks() const;
  bool refreshing(int64_t clock) const { return clock < refresh_end_; }
  uint64_t write_illegal_pairs() const { return write_illegal_pairs_; }
  uint64_t fifo_drops() const { return fifo_drops_; }
  uint64_t fifo_empty_pops() const { return fifo_empty_pops_; }

  std::function<void(const DramEvent&)> on_error;
  std::function<void(const DramReadRecord&)> on_read;
  std::function<void(const DramWriteRecord&)> on_write;

 private:
  struct PendingWrite {
    int64_t  clock;
    int      op;
    uint32_t addr;
    int      wl;
    int      wcrcl;
  };

  void error(int64_t clock, DramError kind, const std::string& text);
  void mode_write(int64_t clock, uint32_t payload);
  void start_read(int64_t clock, int op, uint32_t addr);
  void finish_write(const PendingWrite& write);
  void drive_burst(DramReadRecord& record);

  Channel& channel_;
  const LineCode& code_;
  DramConfig config_;
  uint16_t mode_[256];
  TernaryPrbs lane_prbs_[kRxLanes];
  TernaryPrbs aggressor_prbs_;
  std::deque<std::array<Symbols, kDqLanes>> fifo_;
  std::unordered_map<uint32_t, Burst> memory_;
  std::vector<PendingWrite> pending_;
  std::vector<DramEvent> errors_;
  std::vector<DramCommand> commands_;
  int64_t first_command_ = -1;
  int64_t last_refresh_ = -1;
  int64_t refresh_end_ = 0;
  bool interval_flagged_ = false;
  uint64_t write_illegal_pairs_ = 0;
  uint64_t fifo_drops_ = 0;
  uint64_t fifo_empty_pops_ = 0;
};

}  // namespace pk

// ============================================================================
// tlm.h : transaction-level model of codec, sequencer, monitor and escalation
// ============================================================================
#ifndef PK_TB_TLM_H
#define PK_TB_TLM_H

#include <array>
#include <cstdint>
#include <vector>

#include "code.h"

namespace pk {
namespace tlm {

constexpr int kSteps = 8;

using LaneSyms = Symbols;
using Burst    = std::array<uint64_t, kDqLanes>;  // 60 bits a lane

// ============================================================================
// Codec
// ============================================================================
struct LaneDecode {
  uint64_t data         = 0;
  int      illegal      = 0;
  uint32_t illegal_mask = 0;  // bit k for pair k
};

struct BurstDecode {
  Burst                         data{};
  std::array<uint64_t, kGroups> edc{};
  std::array<int, kRxLanes>     illegal{};
  std::array<bool, kGroups>     crc_fail{};
  bool                          error = false;  // dfi_rddata_err
};

LaneSyms    encode_lane(uint64_t data);
LaneDecode  decode_lane(const LaneSyms& syms);
uint8_t     pair_symbols(int value, int which);  // which 0 first, 1 second
bool        pair_illegal(uint8_t first, uint8_t second);
int         pair_value(uint8_t first, uint8_t second);
uint16_t    group_crc(const Burst& data, int group);
uint64_t    edc_word(uint16_t crc);
uint64_t    edc_hold();
int         crc_width();
BurstDecode decode_burst(const std::array<LaneSyms, kRxLanes>& rx);

// Symbols the DRAM drives for a read of the given data, EDC lanes included
std::array<LaneSyms, kRxLanes> read_symbols(const Burst& data);

// ============================================================================
// Sequencer decisions
// ============================================================================
struct Run {
  int first = -1;
  int last  = -1;
  int width() const { return first < 0 ? 0 : last - first + 1; }
};

struct SweepDecision {
  bool pass = false;
  Run  run;
  int  centre_lo = -1;  // floor of the run's middle
  int  centre_hi = -1;  // ceiling of the run's middle
};

// Point i of a sweep is at setting origin + i. A point passes when its error
// count is at most the tolerance.
Run           longest_run(const std::vector<bool>& pass);
SweepDecision decide(const std::vector<bool>& pass, int origin, int min_width);

// Outcome of one step over its attempts, one entry per attempt and lane
struct StepOutcome {
  uint32_t pass_mask    = 0;
  uint32_t dead_mask    = 0;
  uint32_t retried_mask = 0;
  int      attempts     = 0;
};

// attempt_pass[a] holds the lanes that passed attempt a. Lanes that pass an
// attempt leave the step, the rest are retried up to `retries` times.
StepOutcome step_outcome(const std::vector<uint32_t>& attempt_pass, uint32_t lanes, int retries);

// Steps run by a training or a restart, in order
std::vector<int> steps_run(uint32_t step_enable, int restart_step);

// ============================================================================
// Monitor
// ============================================================================
struct MonitorConfig {
  int      bucket_log2 = 10;
  bool     alarm_en    = true;
  uint32_t lane_level  = 64;
  uint32_t slice_level = 256;
  uint64_t origin      = 0;  // clock from which the bucket count runs
};

class Monitor {
 public:
  static constexpr int kBuckets = 16;

  explicit Monitor(const MonitorConfig& config = MonitorConfig()) : config_(config) {}

  void configure(const MonitorConfig& config) { config_ = config; }
  void set_dead(uint32_t dead_mask) { dead_ = dead_mask; }

  void advance(uint64_t clock);
  void illegal(int lane, int count, uint64_t clock);
  void crc_read_fail(int group, uint64_t clock);
  void crc_write_fail(int group, uint64_t clock);
  void clear_counters();

  uint32_t illegal_count(int lane) const { return illegal_[lane]; }
  uint32_t crc_read(int group) const { return crc_rd_[group]; }
  uint32_t crc_write(int group) const { return crc_wr_[group]; }
  uint32_t lane_window(int lane) const;
  uint32_t slice_window() const;  // dead lanes and their groups left out
  bool     lane_alarm(int lane) const;
  bool     slice_alarm() const;
  uint32_t alarms() const;          // ALARMS register layout
  bool     retrain_wanted() const;  // an alarm on the slice or a live lane

  // All-clear: a quiet count of bucket boundaries with no alarm reaches 16.
  // Before training is done, and from the end of a retrain or eye scan, the
  // count is held at zero until the monitor takes in the next result of a
  // controller burst (the data of a RD or the CRC word of a WR).
  void retrain_done(uint64_t clock);  // clears the windows as well
  void wait_for_traffic();
  void traffic(uint64_t clock);
  int  quiet() const { return quiet_; }
  bool waiting() const { return waiting_; }
  bool all_clear() const { return quiet_ >= kBuckets; }

 private:
  void     bump(uint32_t& counter, uint32_t by);
  void     add_event(int lane, int group, uint32_t count, uint64_t clock);
  void     note_quiet();
  uint64_t bucket_of(uint64_t clock) const;

  MonitorConfig config_;
  uint32_t      dead_    = 0;
  uint64_t      current_ = 0;  // bucket index in progress
  int           quiet_   = 0;  // boundaries passed with no alarm, up to 16
  bool          waiting_ = false;

  std::array<uint32_t, kRxLanes> illegal_{};
  std::array<uint32_t, kGroups>  crc_rd_{};
  std::array<uint32_t, kGroups>  crc_wr_{};

  // Ring of buckets: per-lane illegal pairs and per-group CRC failures
  std::array<std::array<uint32_t, kRxLanes>, kBuckets> lane_bucket_{};
  std::array<std::array<uint32_t, kGroups>, kBuckets>  crc_bucket_{};
};

// ============================================================================
// Retrain escalation
// ============================================================================
// Retrain state of the update controller. Crossings are rising edges of the
// retrain alarm after dfi_init_complete. The grant and end of each retrain or
// eye scan and the monitor's all-clear are given as they happen.
class Escalation {
 public:
  enum Outcome { kIgnored, kRetrain, kStop };

  explicit Escalation(int limit = 3) { set_limit(limit); }

  void    set_limit(int limit) { limit_ = limit & 15; }
  Outcome crossing();
  void    software_retrain();  // TRAIN_START after dfi_init_complete
  void    grant();
  void    done();
  void    scan(bool running);
  bool    all_clear();  // true where it cleared a count or a stop

  int  state() const;  // STATUS.RETRAIN
  int  count() const { return count_; }
  bool stopped() const { return stopped_; }
  bool running() const { return running_; }

 private:
  int  limit_    = 3;
  int  count_    = 0;
  bool needed_   = false;
  bool running_  = false;
  bool scanning_ = false;
  bool stopped_  = false;
  bool by_alarm_ = false;  // the retrain needed or running counts
};

}  // namespace tlm
}  // namespace pk

#endif

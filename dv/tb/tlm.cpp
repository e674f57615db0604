// ============================================================================
// tlm.cpp : transaction-level model of codec, sequencer, monitor and escalation
// ============================================================================
#include "tlm.h"

#include <algorithm>

namespace pk {
namespace tlm {

namespace {

int popcount32(uint32_t value) {
  int count = 0;
  for (; value; value &= value - 1) ++count;
  return count;
}

uint32_t saturate16(uint64_t value) {
  return value > 0xFFFFu ? 0xFFFFu : uint32_t(value);
}

}  // namespace

// ============================================================================
// Codec
// ============================================================================
LaneSyms encode_lane(uint64_t data) {
  LaneSyms syms{};
  LineCode::shared().encode(data & kLaneMask, syms);
  return syms;
}

LaneDecode decode_lane(const LaneSyms& syms) {
  LaneDecode result;
  uint32_t   mask     = 0;
  result.data         = LineCode::shared().decode(syms, &mask);
  result.illegal_mask = mask;
  result.illegal      = popcount32(mask);
  return result;
}

uint8_t pair_symbols(int value, int which) {
  const LineCode& code = LineCode::shared();
  return which == 0 ? code.pair_first(value) : code.pair_second(value);
}

bool pair_illegal(uint8_t first, uint8_t second) {
  return LineCode::shared().pair_value(first, second) < 0;
}

int pair_value(uint8_t first, uint8_t second) {
  int value = LineCode::shared().pair_value(first, second);
  return value < 0 ? 0 : value;
}

uint16_t group_crc(const Burst& data, int group) {
  return static_cast<uint16_t>(LineCode::shared().crc_group(&data[kGroupDq * group]));
}

int crc_width() {
  return LineCode::shared().crc_width();
}

uint64_t edc_hold() {
  return LineCode::shared().edc_hold();
}

uint64_t edc_word(uint16_t crc) {
  int      width = crc_width();
  uint64_t mask  = (uint64_t(1) << width) - 1;
  return ((edc_hold() & ~mask) | (uint64_t(crc) & mask)) & kLaneMask;
}

BurstDecode decode_burst(const std::array<LaneSyms, kRxLanes>& rx) {
  BurstDecode result;
  for (int lane = 0; lane < kRxLanes; ++lane) {
    LaneDecode lane_result = decode_lane(rx[lane]);
    result.illegal[lane]   = lane_result.illegal;
    if (lane < kDqLanes) {
      result.data[lane] = lane_result.data;
      if (lane_result.illegal) result.error = true;
    } else {
      result.edc[lane - kDqLanes] = lane_result.data;
    }
  }
  for (int group = 0; group < kGroups; ++group) {
    uint64_t expected      = LineCode::shared().edc_word(&result.data[kGroupDq * group]);
    result.crc_fail[group] = (expected & kLaneMask) != (result.edc[group] & kLaneMask);
    if (result.crc_fail[group]) result.error = true;
  }
  return result;
}

std::array<LaneSyms, kRxLanes> read_symbols(const Burst& data) {
  std::array<LaneSyms, kRxLanes> rx{};
  for (int lane = 0; lane < kDqLanes; ++lane) rx[lane] = encode_lane(data[lane]);
  for (int group = 0; group < kGroups; ++group) {
    rx[kDqLanes + group] = encode_lane(LineCode::shared().edc_word(&data[kGroupDq * group]));
  }
  return rx;
}

// ============================================================================
// Sequencer decisions
// ============================================================================
Run longest_run(const std::vector<bool>& pass) {
  Run best;
  int start = -1;
  for (int i = 0; i <= static_cast<int>(pass.size()); ++i) {
    bool ok = i < static_cast<int>(pass.size()) && pass[i];
    if (ok && start < 0) start = i;
    if (!ok && start >= 0) {
      // The earliest of equal runs is kept
      if (i - start > best.width()) {
        best.first = start;
        best.last  = i - 1;
      }
      start = -1;
    }
  }
  return best;
}

SweepDecision decide(const std::vector<bool>& pass, int origin, int min_width) {
  SweepDecision decision;
  decision.run  = longest_run(pass);
  decision.pass = decision.run.width() > 0 && decision.run.width() >= min_width;
  if (decision.run.width() > 0) {
    decision.run.first += origin;
    decision.run.last += origin;
    decision.centre_lo = decision.run.first + (decision.run.width() - 1) / 2;
    decision.centre_hi = decision.run.first + decision.run.width() / 2;
  }
  return decision;
}

StepOutcome step_outcome(const std::vector<uint32_t>& attempt_pass, uint32_t lanes, int retries) {
  StepOutcome outcome;
  uint32_t    remaining = lanes;
  for (int attempt = 0; attempt <= retries && remaining; ++attempt) {
    uint32_t passed =
        attempt < static_cast<int>(attempt_pass.size()) ? (attempt_pass[attempt] & remaining) : 0;
    if (attempt > 0) outcome.retried_mask |= remaining;
    outcome.pass_mask |= passed;
    remaining &= ~passed;
    outcome.attempts = attempt + 1;
  }
  outcome.dead_mask = remaining;
  return outcome;
}

std::vector<int> steps_run(uint32_t step_enable, int restart_step) {
  std::vector<int> steps;
  for (int step = std::max(1, restart_step); step <= kSteps; ++step) {
    if ((step_enable >> step) & 1u) steps.push_back(step);
  }
  return steps;
}

// ============================================================================
// Monitor
// ============================================================================
uint64_t Monitor::bucket_of(uint64_t clock) const {
  return clock < config_.origin ? 0 : (clock - config_.origin) >> config_.bucket_log2;
}

void Monitor::advance(uint64_t clock) {
  uint64_t target = bucket_of(clock);
  if (target <= current_) return;

  // Every bucket passed over is emptied as it is entered, and each boundary
  // counts toward the all-clear once the alarms have fallen
  uint64_t passed = target - current_;
  uint64_t steps  = std::min<uint64_t>(passed, kBuckets);
  for (uint64_t i = 1; i <= steps; ++i) {
    int slot = static_cast<int>((current_ + i) % kBuckets);
    lane_bucket_[slot].fill(0);
    crc_bucket_[slot].fill(0);
    if (alarms() || waiting_) quiet_ = 0;
    else if (quiet_ < kBuckets) ++quiet_;
  }

  // Boundaries beyond the first 16 meet empty windows
  if (passed > steps) {
    if (alarms() || waiting_) quiet_ = 0;
    else quiet_ = static_cast<int>(std::min<uint64_t>(kBuckets, quiet_ + (passed - steps)));
  }
  current_ = target;
}

void Monitor::note_quiet() {
  if (alarms() || waiting_) quiet_ = 0;
}

void Monitor::retrain_done(uint64_t clock) {
  advance(clock);
  for (auto& bucket : lane_bucket_) bucket.fill(0);
  for (auto& bucket : crc_bucket_) bucket.fill(0);
  wait_for_traffic();
}

void Monitor::wait_for_traffic() {
  waiting_ = true;
  quiet_   = 0;
}

// The boundaries up to the clock of the result still wait
void Monitor::traffic(uint64_t clock) {
  advance(clock);
  waiting_ = false;
  note_quiet();
}

void Monitor::bump(uint32_t& counter, uint32_t by) {
  uint64_t sum = uint64_t(counter) + by;
  counter      = sum > 0xFFFFFFFFu ? 0xFFFFFFFFu : uint32_t(sum);
}

void Monitor::add_event(int lane, int group, uint32_t count, uint64_t clock) {
  advance(clock);
  int slot = static_cast<int>(current_ % kBuckets);
  if (lane >= 0) lane_bucket_[slot][lane] += count;
  if (group >= 0) crc_bucket_[slot][group] += count;
  note_quiet();
}

void Monitor::illegal(int lane, int count, uint64_t clock) {
  if (count <= 0) return;
  bump(illegal_[lane], static_cast<uint32_t>(count));
  add_event(lane, -1, static_cast<uint32_t>(count), clock);
}

void Monitor::crc_read_fail(int group, uint64_t clock) {
  bump(crc_rd_[group], 1);
  add_event(-1, group, 1, clock);
}

void Monitor::crc_write_fail(int group, uint64_t clock) {
  bump(crc_wr_[group], 1);
  add_event(-1, group, 1, clock);
}

void Monitor::clear_counters() {
  illegal_.fill(0);
  crc_rd_.fill(0);
  crc_wr_.fill(0);
}

uint32_t Monitor::lane_window(int lane) const {
  uint64_t sum = 0;
  for (const auto& bucket : lane_bucket_) sum += bucket[lane];
  return saturate16(sum);
}

uint32_t Monitor::slice_window() const {
  uint64_t sum = 0;
  for (int lane = 0; lane < kRxLanes; ++lane) {
    if (!((dead_ >> lane) & 1u)) sum += lane_window(lane);
  }
  for (int group = 0; group < kGroups; ++group) {
    uint32_t group_lanes = (0xFFu << (kGroupDq * group)) | (1u << (kDqLanes + group));
    if (dead_ & group_lanes) continue;
    for (const auto& bucket : crc_bucket_) sum += bucket[group];
  }
  return saturate16(sum);
}

bool Monitor::lane_alarm(int lane) const {
  return config_.alarm_en && !((dead_ >> lane) & 1u) && lane_window(lane) >= config_.lane_level;
}

bool Monitor::slice_alarm() const {
  return config_.alarm_en && slice_window() >= config_.slice_level;
}

uint32_t Monitor::alarms() const {
  uint32_t bits = 0;
  for (int lane = 0; lane < kRxLanes; ++lane) {
    if (lane_alarm(lane)) bits |= 1u << lane;
  }
  if (slice_alarm()) bits |= 1u << kRxLanes;
  return bits;
}

bool Monitor::retrain_wanted() const {
  return alarms() != 0;
}

// ============================================================================
// Retrain escalation
// ============================================================================
// A crossing finds the count at the limit and stops escalation, or asks for
// a retrain that counts once it completes. Crossings while a retrain is
// needed or runs are dropped. The all-clear restarts escalation, but never
// while a retrain or eye scan runs, because the monitor sees no traffic then.
Escalation::Outcome Escalation::crossing() {
  if (stopped_ || needed_ || running_) return kIgnored;
  if (count_ >= limit_) {
    stopped_ = true;
    return kStop;
  }
  needed_   = true;
  by_alarm_ = true;
  return kRetrain;
}

void Escalation::software_retrain() {
  if (needed_ || running_) return;
  needed_   = true;
  by_alarm_ = false;
}

void Escalation::grant() {
  if (!needed_) return;
  needed_  = false;
  running_ = true;
}

void Escalation::done() {
  if (!running_) return;
  running_ = false;
  if (by_alarm_ && count_ < 15) ++count_;
}

void Escalation::scan(bool running) {
  scanning_ = running;
}

bool Escalation::all_clear() {
  if (running_ || scanning_ || (count_ == 0 && !stopped_)) return false;
  count_   = 0;
  stopped_ = false;
  return true;
}

int Escalation::state() const {
  if (stopped_) return 3;
  if (running_) return 2;
  return needed_ ? 1 : 0;
}

}  // namespace tlm
}  // namespace pk

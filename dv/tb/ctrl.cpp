// ============================================================================
// ctrl.cpp : memory controller model on the DFI side
// ============================================================================
#include "ctrl.h"

#include <algorithm>

#include "Vpk_slice.h"
#include "harness.h"

namespace pk {

Controller::Controller(Harness& harness)
    : harness_(harness), rng_(harness.config().seed * 0x2545F4914F6CDD1Dull + 7) {}

void Controller::set_latency(int wrlat, int rdlat) {
  wrlat_ = wrlat;
  rdlat_ = rdlat;
}

void Controller::on_reset() {
  // Writes still in flight at the reset are lost
  int64_t clock = static_cast<int64_t>(harness_.now());
  for (auto it = memory_.begin(); it != memory_.end();) {
    if (clock - it->second.written < config_.hazard)
      it = memory_.erase(it);
    else
      ++it;
  }
  queue_.clear();
  expects_.clear();
  wrdata_.clear();
  reserve_.clear();
  write_checks_.clear();
  last_read_.clear();
  last_ref_       = -1;
  gap_until_      = -1;
  raw_pending_    = false;
  run_left_       = 0;
  gap_left_       = 0;
  ack_            = false;
  req_seen_       = false;
  write_then_ack_ = false;
  granting_       = false;
  dropped_        = false;
  ref_with_ack_   = false;
  window_open_    = false;
  init_seen_      = false;
  ref_owed_       = false;
}

Burst Controller::random_burst() {
  Burst data{};
  for (auto& lane : data) lane = rng_() & kLaneMask;
  return data;
}

void Controller::write(uint32_t addr, const Burst& data) {
  queue_.push_back({kOpWr, addr, data});
}
void Controller::read(uint32_t addr) {
  queue_.push_back({kOpRd, addr, Burst{}});
}

void Controller::raw_command(int op, uint32_t addr) {
  raw_pending_ = true;
  raw_op_      = op;
  raw_addr_    = addr;
}

void Controller::stray_wrdata(int64_t clock, const Burst& data) { wrdata_[clock] = data; }

bool Controller::quiet() const {
  return queue_.empty() && expects_.empty() && wrdata_.empty();
}

bool Controller::drain(uint64_t limit) {
  bool traffic    = config_.traffic;
  config_.traffic = false;
  bool done       = harness_.run_until([this] { return quiet(); }, limit);
  config_.traffic = traffic;
  if (!done)
    harness_.fail("controller: traffic not drained within %llu clocks",
                  static_cast<unsigned long long>(limit));
  return done;
}

// ============================================================================
// Bus rules
// ============================================================================
bool Controller::owns_bus(int64_t clock) const {
  return !harness_.init_complete() || (ack_ && !config_.ignore_ack) || clock < gap_until_;
}

bool Controller::can_issue(int op, uint32_t addr, int64_t clock) const {
  const SliceTiming& timing = harness_.timing();
  auto               at     = [this](int64_t interval) {
    auto it = reserve_.find(interval);
    return it == reserve_.end() ? Reserve() : it->second;
  };

  if (op == kOpRd) {
    Reserve slot = at(clock + timing.rl);
    if (slot.dq_write || slot.edc_write) return false;
    auto stored = memory_.find(addr);
    if (stored != memory_.end() && clock - stored->second.written < config_.hazard) return false;
    return true;
  }
  if (op == kOpWr) {
    if (at(clock + timing.wl).dq_read || at(clock + timing.wl + 1).dq_read) return false;
    if (at(clock + timing.wl + timing.wcrcl).edc_read) return false;
    auto read = last_read_.find(addr);
    if (read != last_read_.end() && clock - read->second < config_.hazard) return false;
    auto stored = memory_.find(addr);
    if (stored != memory_.end() && clock - stored->second.written < config_.hazard) return false;
    return true;
  }
  return true;
}

void Controller::issue(int op, uint32_t addr, const Burst* data, int64_t clock) {
  Vpk_slice&         top    = harness_.dut();
  const SliceTiming& timing = harness_.timing();
  top.dfi_cmd_valid         = 1;
  top.dfi_cmd_op            = static_cast<uint8_t>(op);
  top.dfi_cmd_addr          = addr;
  last_cmd_                 = clock;
  if (window_open_ && window_.release >= 0 && window_.first_cmd < 0) {
    window_.first_cmd = clock;
    windows_.push_back(window_);
    window_open_ = false;
  }

  if (op == kOpRd) {
    top.dfi_rddata_en = 1;
    auto  stored      = memory_.find(addr);
    bool  known       = stored != memory_.end();
    Burst expected    = known ? stored->second.data : Burst{};
    expects_.push_back({clock, clock + rdlat_, addr, expected, known});
    reserve_[clock + timing.rl].dq_read  = true;
    reserve_[clock + timing.rl].edc_read = true;
    last_read_[addr]                     = clock;
    ++reads_;
  } else if (op == kOpWr) {
    wrdata_[clock + wrlat_]                              = *data;
    reserve_[clock + timing.wl].dq_write                 = true;
    reserve_[clock + timing.wl + 1].dq_write             = true;
    reserve_[clock + timing.wl + timing.wcrcl].edc_write = true;
    Stored& stored                                       = memory_[addr];
    stored.data                                          = *data;
    stored.clean                                         = true;
    stored.written                                       = clock;
    write_checks_.push_back({clock + timing.dfi_to_dram(), *data});
    ++writes_;
    if (wrlat_ == 0) {
      top.dfi_wrdata_en = 1;
      uint32_t* words   = &top.dfi_wrdata[0];
      for (int lane = 0; lane < kDqLanes; ++lane) set_lane_word(words, lane, (*data)[lane]);
      wrdata_.erase(clock);
    }
  } else if (op == kOpRef) {
    last_ref_  = clock;
    gap_until_ = clock + timing.trfc;
    ++refreshes_;
  }
}

bool Controller::pick_random(int64_t clock, int& op, uint32_t& addr) {
  // A run keeps one direction, and a blocked turnaround waits rather than
  // switching, so reads and writes keep their programmed shares.
  int candidate = run_read_ ? kOpRd : kOpWr;
  for (int tries = 0; tries < 8; ++tries) {
    uint32_t a = static_cast<uint32_t>(rng_() % static_cast<uint64_t>(config_.addresses)) * 64u;
    if (candidate == kOpRd && !memory_.count(a)) {
      if (memory_.empty()) candidate = kOpWr;
      continue;
    }
    if (can_issue(candidate, a, clock)) {
      op   = candidate;
      addr = a;
      return true;
    }
  }
  return false;
}

void Controller::start_gap() {
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  double                                 run = (1.0 + config_.max_run) / 2.0;
  double mean = run * (1.0 - config_.occupancy) / std::max(0.01, config_.occupancy);
  std::geometric_distribution<int>   gap(1.0 / (1.0 + mean));
  std::uniform_int_distribution<int> length(1, std::max(1, config_.max_run));
  gap_left_ = gap(rng_);
  run_left_ = length(rng_);
  run_read_ = unit(rng_) < config_.read_share;

  // Turnarounds cost clocks, so gaps are dropped while behind the target
  if (double(busy_clocks_) < config_.occupancy * double(owned_clocks_)) gap_left_ = 0;
}

// ============================================================================
// Clock
// ============================================================================
void Controller::step() {
  Vpk_slice& top   = harness_.dut();
  int64_t    clock = static_cast<int64_t>(harness_.now());

  top.dfi_cmd_valid = 0;
  top.dfi_cmd_op    = 0;
  top.dfi_cmd_addr  = 0;
  top.dfi_rddata_en = 0;
  top.dfi_wrdata_en = 0;

  handle_read_data(clock);
  handle_update(clock);
  top.dfi_phyupd_ack = ack_ ? 1 : 0;

  // Write data due in this clock
  auto due = wrdata_.find(clock);
  if (due != wrdata_.end()) {
    top.dfi_wrdata_en = 1;
    uint32_t* words   = &top.dfi_wrdata[0];
    for (int lane = 0; lane < kDqLanes; ++lane) set_lane_word(words, lane, due->second[lane]);
    wrdata_.erase(due);
  }
  while (!reserve_.empty() && reserve_.begin()->first < clock - 64)
    reserve_.erase(reserve_.begin());

  if (harness_.init_complete()) before_init_ok_ = false;
  if (harness_.init_complete() && !init_seen_) {
    init_seen_ = true;
    ref_owed_  = config_.refresh_first;
  }
  if (raw_pending_) {
    raw_pending_      = false;
    before_init_ok_   = true;
    top.dfi_cmd_valid = 1;
    top.dfi_cmd_op    = static_cast<uint8_t>(raw_op_);
    top.dfi_cmd_addr  = raw_addr_;
    if (raw_op_ == kOpRd) top.dfi_rddata_en = 1;
    return;
  }

  // A REF in the clock of the acknowledge, which breaks the bus rules
  if (ref_with_ack_) {
    ref_with_ack_ = false;
    issue(kOpRef, 0, nullptr, clock);
    ++busy_clocks_;
    return;
  }

  if (owns_bus(clock)) return;
  ++owned_clocks_;

  // Refresh first, every tREFI
  const SliceTiming& timing = harness_.timing();
  if (config_.refresh && (last_ref_ < 0 || clock >= last_ref_ + timing.trefi || ref_owed_)) {
    ref_owed_ = false;
    issue(kOpRef, 0, nullptr, clock);
    ++busy_clocks_;
    return;
  }

  // A WR in the clock the request is first seen, granted in the next clock
  if (config_.grant == Grant::AfterWrite && harness_.phyupd_req() && !granting_ &&
      !write_then_ack_) {
    for (int tries = 0; tries < 64; ++tries) {
      uint32_t a = static_cast<uint32_t>(rng_() % static_cast<uint64_t>(config_.addresses)) * 64u;
      if (!can_issue(kOpWr, a, clock)) continue;
      Burst data = random_burst();
      issue(kOpWr, a, &data, clock);
      ++busy_clocks_;
      write_then_ack_ = true;
      break;
    }
    return;
  }

  if (!queue_.empty()) {
    Pending& next = queue_.front();
    if (can_issue(next.op, next.addr, clock)) {
      issue(next.op, next.addr, &next.data, clock);
      queue_.pop_front();
      ++busy_clocks_;
    }
    return;
  }

  if (config_.stream != kOpNop) {
    uint64_t index = stream_next_ % static_cast<uint64_t>(std::max(1, config_.stream_count));
    uint32_t addr  = config_.stream_base + 64u * static_cast<uint32_t>(index);
    if (!can_issue(config_.stream, addr, clock)) return;
    Burst data = config_.stream == kOpWr ? random_burst() : Burst{};
    issue(config_.stream, addr, &data, clock);
    ++busy_clocks_;
    ++stream_next_;
    return;
  }

  if (!config_.traffic) return;
  if (run_left_ == 0 && gap_left_ == 0) start_gap();
  if (gap_left_ > 0) {
    --gap_left_;
    return;
  }
  int      op   = kOpWr;
  uint32_t addr = 0;
  if (!pick_random(clock, op, addr)) return;
  Burst data = random_burst();
  issue(op, addr, &data, clock);
  ++busy_clocks_;
  --run_left_;
}

// ============================================================================
// Read data
// ============================================================================
void Controller::handle_read_data(int64_t clock) {
  while (!expects_.empty() && expects_.front().due < clock) {
    const Expect& lost = expects_.front();
    harness_.fail("controller: no read data for the RD of clock %lld (address 0x%x), due at %lld",
                  static_cast<long long>(lost.issue), lost.addr, static_cast<long long>(lost.due));
    expects_.pop_front();
  }
  if (!harness_.rddata_valid() || harness_.in_reset()) return;
  if (expects_.empty() || expects_.front().due != clock) {
    // A command passed through before init may or may not return data
    if (before_init_ok_) return;
    harness_.fail("controller: dfi_rddata_valid with no read due");
    return;
  }

  Expect expect = expects_.front();
  expects_.pop_front();

  const SliceTiming& timing = harness_.timing();
  ReadReturn         ret;
  ret.issue      = expect.issue;
  ret.dram_clock = expect.issue + timing.dfi_to_dram();
  ret.clock      = clock;
  ret.addr       = expect.addr;
  ret.data       = harness_.rddata();
  ret.expected   = expect.data;
  ret.known      = expect.known;
  ret.err        = harness_.rddata_err();

  // Eye state at the settings of the sampled interval
  int64_t         interval = ret.dram_clock + timing.rl;
  const AfeCodes* codes    = harness_.codes_at(interval);
  ret.eye_open             = codes != nullptr && harness_.all_rx_open(*codes);
  for (int lane = 0; ret.eye_open && lane < kRxLanes; ++lane) {
    if (!harness_.channel().rx_settled(lane, interval)) ret.eye_open = false;
  }

  if (read_hook && read_hook(ret)) return;

  if (!ret.known || !ret.eye_open) {
    ++reads_unchecked_;
    return;
  }
  ++reads_checked_;
  bool match = ret.data == ret.expected;
  if (!match) {
    ++mismatches_;
    for (int lane = 0; lane < kDqLanes; ++lane) {
      if (ret.data[lane] == ret.expected[lane]) continue;
      harness_.fail(
          "controller: read of 0x%x (RD at %lld) lane %d data 0x%015llx, written 0x%015llx",
          ret.addr, static_cast<long long>(ret.issue), lane,
          static_cast<unsigned long long>(ret.data[lane]),
          static_cast<unsigned long long>(ret.expected[lane]));
    }
  }
  if (config_.check_error_flag && ret.err) {
    harness_.fail("controller: dfi_rddata_err on a clean read of 0x%x (RD at %lld)", ret.addr,
                  static_cast<long long>(ret.issue));
  }
}

// ============================================================================
// DRAM side
// ============================================================================
void Controller::on_dram_write(const DramWriteRecord& record) {
  if (record.op != kOpWr) return;
  while (!write_checks_.empty() && write_checks_.front().first < record.clock) {
    write_checks_.pop_front();
  }
  if (write_checks_.empty() || write_checks_.front().first != record.clock) return;
  Burst sent = write_checks_.front().second;
  write_checks_.pop_front();

  // Eye state at the TX settings of the burst's words
  const SliceTiming& timing = harness_.timing();
  int64_t            word   = record.clock + timing.wl - 1;
  bool               open   = true;
  for (int64_t clock = word; clock <= word + 1 && open; ++clock) {
    const AfeCodes* codes = harness_.codes_at(clock);
    open                  = codes != nullptr && harness_.all_tx_open(*codes);
    for (int lane = 0; open && lane < kTxLanes; ++lane) {
      if (!harness_.channel().tx_settled(lane, clock)) open = false;
    }
  }

  auto stored = memory_.find(record.addr);
  if (stored == memory_.end()) return;
  if (open) {
    for (int lane = 0; lane < kDqLanes; ++lane) {
      if (record.data[lane] == sent[lane] || ((harness_.eye_mask() >> lane) & 1u)) continue;
      harness_.fail(
          "controller: DRAM stored 0x%015llx on lane %d for the WR of DRAM clock %lld, "
          "sent 0x%015llx with the write eye open",
          static_cast<unsigned long long>(record.data[lane]), lane,
          static_cast<long long>(record.clock), static_cast<unsigned long long>(sent[lane]));
    }
  } else if (stored->second.data == sent) {
    // Reads then check the read path against what the DRAM holds
    stored->second.data  = record.data;
    stored->second.clean = false;
  }
}

// ============================================================================
// PHY-update handshake
// ============================================================================
void Controller::handle_update(int64_t clock) {
  const bool req = harness_.phyupd_req();

  if (req && !req_seen_) {
    req_rise_    = clock;
    window_      = UpdateWindow();
    window_.type = harness_.phyupd_type();
    window_.rise = clock;
    window_open_ = true;
  }
  if (!req && req_seen_) {
    req_fall_    = clock;
    window_.fall = clock;
  }

  if (!req) dropped_ = false;
  if (!granting_ && !dropped_ && req) {
    bool give = false;
    switch (config_.grant) {
      case Grant::Prompt:
        give = true;
        break;
      case Grant::Late:
        give = clock >= req_rise_ + config_.grant_delay;
        break;
      case Grant::AtTimeout:
        give = clock == req_rise_ + config_.resp_timeout + config_.grant_delay;
        break;
      case Grant::AfterWrite:
        give = write_then_ack_;
        break;
      case Grant::WithRefresh:
        give = config_.refresh && clock >= gap_until_ &&
               (last_ref_ < 0 || clock >= last_ref_ + harness_.timing().trefi);
        ref_with_ack_ = give;
        break;
      case Grant::RefreshDue:
        give = clock >= gap_until_ &&
               (last_ref_ < 0 || clock >= last_ref_ + harness_.timing().trefi);
        break;
      case Grant::Deny:
      case Grant::AfterWithdraw:
        break;
    }
    if (give) {
      write_then_ack_  = false;
      granting_        = true;
      window_.granted  = true;
      window_.ack      = clock;
      window_.last_cmd = last_cmd_;
    }
  }

  if (!granting_ && !req && req_seen_) {
    // Withdrawn without a grant
    if (config_.grant == Grant::AfterWithdraw) {
      granting_       = true;
      window_.ack     = clock;
      window_.granted = false;
    } else if (window_open_) {
      windows_.push_back(window_);
      window_open_ = false;
    }
  }

  if (granting_) {
    ack_ = true;
    // A rule-breaking acknowledge is held for one clock at least
    int hold = window_.granted ? config_.release : std::max(1, config_.release);
    if (req && window_.granted && config_.ack_pulse > 0 &&
        clock >= window_.ack + config_.ack_pulse) {
      // Dropped while the request is still high, and not given again
      ack_            = false;
      granting_       = false;
      dropped_        = true;
      window_.release = clock;
    } else if (!req && clock >= req_fall_ + hold) {
      ack_            = false;
      granting_       = false;
      window_.release = clock;
      if (window_.granted && window_.type != 0) ref_owed_ = config_.refresh_first;
      if (!window_.granted && window_open_) {
        windows_.push_back(window_);
        window_open_ = false;
      }
    }
  } else {
    ack_ = false;
  }
  req_seen_ = req;
}

int Controller::max_blocked() const {
  int worst = -1;
  for (const auto& window : windows_) {
    if (window.granted && window.type == 0) worst = std::max(worst, window.blocked());
  }
  return worst;
}

void Controller::finish() {
  int64_t clock = static_cast<int64_t>(harness_.now());
  for (const Expect& expect : expects_) {
    if (expect.due < clock) {
      harness_.fail("controller: no read data for the RD of clock %lld",
                    static_cast<long long>(expect.issue));
    }
  }
}

}  // namespace pk

// ============================================================================
// harness.cpp : Verilated slice in its clock loop with models
// ============================================================================
#include "harness.h"

#include <cmath>
#include <cstdarg>

#include "Vpk_slice.h"
#include "ctrl.h"
#include "pk_regs.h"
#include "tests.h"
#include "verilated.h"
#if VM_TRACE_FST
#include "verilated_fst_c.h"
#endif

namespace pk {

namespace {

std::vector<const char*> command_args;

constexpr size_t kHistory = 64;  // clocks of AFE codes kept for the checks

uint32_t field_of(const uint32_t* words, int lsb, int width) {
  return static_cast<uint32_t>(get_bits(words, lsb, width));
}

}  // namespace

void set_command_args(int argc, const char** argv) {
  command_args.assign(argv, argv + argc);
}

// ============================================================================
// Construction
// ============================================================================
Harness::Harness(const HarnessConfig& config) : config_(config), apb_(*this) {
  context_ = std::make_unique<VerilatedContext>();
  if (!command_args.empty()) {
    context_->commandArgs(static_cast<int>(command_args.size()), command_args.data());
  }
  context_->randSeed(static_cast<int>(config.seed & 0x7FFFFFFF));
  context_->fatalOnError(false);
  top_ = std::make_unique<Vpk_slice>(context_.get());
  rebuild_models(config.channel, config.dram);
  ctrl_     = std::make_unique<Controller>(*this);
  watchdog_ = config.watchdog;

  top_->pk_clk   = 0;
  top_->pk_rst_n = 1;
#if VM_TRACE_FST
  // A +trace=FILE run dumps every signal, for debugging a failure
  const char* trace = context_->commandArgsPlusMatch("trace=");
  if (trace && *trace) {
    context_->traceEverOn(true);
    trace_ = new VerilatedFstC;
    top_->trace(trace_, 99);
    trace_->open(trace + 7);
  }
#endif
  top_->eval();
}

Harness::~Harness() {
  if (top_) top_->final();
#if VM_TRACE_FST
  if (trace_) {
    trace_->close();
    delete trace_;
  }
#endif
}

void Harness::rebuild_models(const ChannelConfig& channel, const DramConfig& dram) {
  ChannelConfig channel_config = channel;
  channel_config.settle_clocks = timing_.settle;
  dram_.reset();
  channel_        = std::make_unique<Channel>(channel_config);
  dram_           = std::make_unique<Dram>(*channel_, LineCode::shared(), dram);
  dram_->on_write = [this](const DramWriteRecord& record) {
    if (ctrl_) ctrl_->on_dram_write(record);
  };
  dram_errors_seen_ = 0;
}

// ============================================================================
// Clock loop
// ============================================================================
void Harness::tick() {
  if (context_->gotFinish()) throw TestAbort("simulation finished, assertion or $finish");
  if (clock_ >= watchdog_) {
    fail("watchdog: no progress after %llu clocks", static_cast<unsigned long long>(clock_));
    throw TestAbort("watchdog");
  }

  // Outputs of this clock go to the models
  sample_outputs();

  // Inputs of this clock
  ctrl_->step();
  drive_inputs();
  top_->eval();

  ApbPins& pins = apb_.pins();
  pins.pready   = top_->pready;
  pins.pslverr  = top_->pslverr;
  pins.prdata   = top_->prdata;

  for (auto& hook : monitors_) hook();
  if (reset_asserted_) {
    // A reset ends every burst and request
    flights_.clear();
    update_ = UpdateTrack();
  } else {
    check_flights();
    check_update();
  }
  check_dram_errors();

  // Rising edge that ends the clock
  context_->timeInc(1);
  top_->pk_clk = 1;
  top_->eval();
  dump();
  context_->timeInc(1);
  top_->pk_clk = 0;
  top_->eval();
  dump();
  ++clock_;

  if (context_->gotFinish() || context_->gotError()) {
    fail("assertion failed in the RTL or its checker");
    throw TestAbort("assertion");
  }
}

void Harness::dump() {
#if VM_TRACE_FST
  if (trace_) trace_->dump(context_->time());
#endif
}

void Harness::run(uint64_t clocks) {
  for (uint64_t i = 0; i < clocks; ++i) tick();
}

bool Harness::run_until(const std::function<bool()>& done, uint64_t limit) {
  for (uint64_t i = 0; i < limit; ++i) {
    if (done()) return true;
    tick();
  }
  return done();
}

void Harness::set_reset(bool asserted) {
  if (reset_asserted_ && !asserted) released_ = clock_;
  reset_asserted_ = asserted;
}

void Harness::reset(int clocks) {
  reset_asserted_ = true;
  top_->pk_rst_n  = 0;
  top_->eval();
  run(static_cast<uint64_t>(clocks));
  set_reset(false);
  ctrl_->on_reset();

  // The slice leaves reset on the second edge after the release
  run(2);
  flights_.clear();
  update_ = UpdateTrack();
}

void Harness::sample_outputs() {
  Vpk_slice&      top   = *top_;
  const uint32_t* rx_pi = &top.afe_rx_pi[0];
  const uint32_t* tx_pi = &top.afe_tx_pi[0];
  const uint32_t* upper = &top.afe_thr_upper[0];
  const uint32_t* lower = &top.afe_thr_lower[0];
  for (int lane = 0; lane < kRxLanes; ++lane) {
    codes_.rx_pi[lane] = static_cast<uint8_t>(field_of(rx_pi, 6 * lane, 6));
    codes_.upper[lane] = static_cast<uint8_t>(field_of(upper, 7 * lane, 7));
    codes_.lower[lane] = static_cast<uint8_t>(field_of(lower, 7 * lane, 7));
  }
  for (int lane = 0; lane < kTxLanes; ++lane) {
    codes_.tx_pi[lane] = static_cast<uint8_t>(field_of(tx_pi, 6 * lane, 6));
  }
  codes_.term = top.afe_term_en;
  record_codes();

  const uint32_t* tx_words = &top.afe_tx_sym[0];
  for (int lane = 0; lane < kTxLanes; ++lane) unpack_symbols(tx_words, lane, tx_syms_[lane]);
  tx_en_ = top.afe_tx_en;

  const int64_t clock = static_cast<int64_t>(clock_);
  channel_->tx_clock(clock, tx_syms_.data(), tx_en_, codes_.tx_pi.data());

  // Before the first edge in reset the outputs still hold their random start
  // values, so the models see no command while the slice is held in reset.
  bool     valid = top.dram_cmd_valid && !reset_asserted_;
  int      op    = top.dram_cmd_op;
  uint32_t addr  = top.dram_cmd_addr;

  // dfi_init_complete stays high through a retrain, so the pair-error gate
  // also shuts while a retrain or eye-scan request is up. The slice's own
  // training bursts then run clean.
  bool job_request = top.dfi_phyupd_req && top.dfi_phyupd_type != 0;
  channel_->set_error_gate(!reset_asserted_ && top.dfi_init_complete && !job_request);
  dram_->clock(clock, valid, op, addr);
  if (valid && op != kOpNop && op != 7) {
    if (op == kOpRef) last_refresh_ = clock;
    if (!reset_asserted_) add_flights(op, clock);
  }

  // Samples of this pin interval go on afe_rx_sym in the next clock
  rx_drive_ = rx_next_;
  std::array<Symbols, kRxLanes> samples{};
  channel_->rx_clock(clock, codes_.rx_pi.data(), codes_.upper.data(), codes_.lower.data(),
                     codes_.term, samples.data());
  if (rx_filter) rx_filter(clock, samples);
  rx_next_ = samples;
}

void Harness::drive_inputs() {
  Vpk_slice& top = *top_;
  top.pk_rst_n   = reset_asserted_ ? 0 : 1;

  // Samples of the previous pin interval
  uint32_t* rx_words = &top.afe_rx_sym[0];
  for (int lane = 0; lane < kRxLanes; ++lane) pack_symbols(rx_words, lane, rx_drive_[lane]);

  const ApbPins& pins = apb_.pins();
  top.psel            = pins.psel;
  top.penable         = pins.penable;
  top.pwrite          = pins.pwrite;
  top.paddr           = pins.paddr;
  top.pwdata          = pins.pwdata;
}

void Harness::record_codes() {
  code_history_.push_back(codes_);
  if (code_history_.size() > kHistory) code_history_.pop_front();
}

const AfeCodes* Harness::codes_at(int64_t clock) const {
  int64_t age = static_cast<int64_t>(clock_) - clock;
  if (age < 0 || age >= static_cast<int64_t>(code_history_.size())) return nullptr;
  return &code_history_[code_history_.size() - 1 - static_cast<size_t>(age)];
}

// ============================================================================
// Observed ports
// ============================================================================
bool Harness::init_complete() const {
  return top_->dfi_init_complete;
}
bool Harness::phyupd_req() const {
  return top_->dfi_phyupd_req;
}
int Harness::phyupd_type() const {
  return top_->dfi_phyupd_type;
}
bool Harness::irq() const {
  return top_->irq;
}
bool Harness::rddata_valid() const {
  return top_->dfi_rddata_valid;
}
bool Harness::rddata_err() const {
  return top_->dfi_rddata_err;
}

void Harness::inject_pairs(int64_t dram_ui, const PairPlan& plan) {
  for (const auto& entry : plan.pairs) {
    int     lane = entry.first.first, pair = entry.first.second;
    int     pi   = codes_.rx_pi[lane];
    int64_t n0   = channel_->rx_sample_of(lane, dram_ui + 2 * pair, pi);
    int64_t n1   = channel_->rx_sample_of(lane, dram_ui + 2 * pair + 1, pi);
    channel_->inject_rx(lane, n0, entry.second.first);
    channel_->inject_rx(lane, n1, entry.second.second);
  }
}

Burst Harness::rddata() const {
  Burst           data{};
  const uint32_t* words = &top_->dfi_rddata[0];
  for (int lane = 0; lane < kDqLanes; ++lane) data[lane] = lane_word(words, lane);
  return data;
}

// ============================================================================
// Slice set-up
// ============================================================================
void Harness::program_timing() {
  apb_.wr(PK_REG_TIMING,
          PK_TIMING(timing_.cmd_delay, timing_.rl, timing_.wl, timing_.wcrcl, timing_.settle));
  apb_.wr(PK_REG_REFRESH, PK_REFRESH(timing_.trefi, timing_.trfc));
  dram_->set_refresh(timing_.trefi, timing_.trfc);
  channel_->set_settle(timing_.settle);
}

std::array<LaneRestore, kRxLanes> Harness::analytic_restore(int gate) {
  std::array<LaneRestore, kRxLanes> lanes{};
  for (int lane = 0; lane < kRxLanes; ++lane) {
    double phase           = channel_->read_phase_centre(lane, timing_.rl, gate);
    lanes[lane].read_phase = std::max(0, std::min(5183, static_cast<int>(std::lround(phase))));
    lanes[lane].upper =
        std::max(0, std::min(127, static_cast<int>(std::lround(channel_->upper_centre(lane)))));
    lanes[lane].lower =
        std::max(0, std::min(127, static_cast<int>(std::lround(channel_->lower_centre(lane)))));
    if (lane < kTxLanes) {
      double write            = channel_->write_phase_centre(lane);
      lanes[lane].write_phase = std::max(0, std::min(1023, static_cast<int>(std::lround(write))));
    } else {
      lanes[lane].write_phase = 0;
    }
  }
  return lanes;
}

void Harness::restore(const std::array<LaneRestore, kRxLanes>& lanes, int gate, uint64_t limit) {
  for (int lane = 0; lane < kRxLanes; ++lane) {
    const LaneRestore& value = lanes[lane];
    apb_.lane_wr(lane, PK_LN_RESTORE_RX, PK_LN_RX(value.read_phase, value.upper, value.lower));
    if (lane < kTxLanes) apb_.lane_wr(lane, PK_LN_RESTORE_TX, value.write_phase);
  }
  apb_.wr(PK_REG_RESTORE_GATE, static_cast<uint32_t>(gate));
  apb_.wr(PK_REG_CTRL, PK_CTRL_RESTORE_START);
  restored_ = lanes;
  gate_     = gate;

  if (!run_until([this] { return init_complete(); }, limit)) {
    fail("restore: dfi_init_complete not raised within %llu clocks",
         static_cast<unsigned long long>(limit));
    throw TestAbort("restore");
  }
  read_latency();
}

void Harness::restore_analytic(int gate) {
  if (gate < 0) gate = default_gate();
  restore(analytic_restore(gate), gate);
}

void Harness::disable_tracking() {
  apb_.field(PK_REG_TRACK, 0, 1, 0);
}

void Harness::read_latency() {
  uint32_t latency = apb_.rd(PK_REG_LATENCY);
  int      wrlat   = static_cast<int>(PK_LATENCY_WRLAT(latency));
  int      gate    = static_cast<int>(PK_LATENCY_GATE(latency));
  int      rdlat   = static_cast<int>(PK_LATENCY_RDLAT(latency));
  check(wrlat == timing_.wrlat(), "LATENCY.tWRLAT %d, expected CMD_DELAY + WL - 5 = %d", wrlat,
        timing_.wrlat());
  check(rdlat == timing_.cmd_delay + gate + 6,
        "LATENCY.tRDLAT %d, expected CMD_DELAY + GATE + 6 = %d", rdlat,
        timing_.cmd_delay + gate + 6);
  gate_ = gate;
  ctrl_->set_latency(wrlat, rdlat);
}

bool Harness::train(const char* test, uint64_t watchdog, uint64_t limit, uint64_t* clocks,
                    const std::function<void()>& started) {
  uint64_t start = clock_;
  set_watchdog(watchdog);
  apb_.wr(PK_REG_CTRL, PK_CTRL_TRAIN_START);
  if (started) started();
  bool done = run_until([this] { return init_complete(); }, limit);
  if (clocks) *clocks = clock_ - start;
  if (!check(done, "%s: training not complete within %llu clocks", test,
             static_cast<unsigned long long>(limit))) {
    return false;
  }
  read_latency();
  return true;
}

void Harness::lane_error(int lane, uint32_t lanes, TrainedError& result) {
  std::array<int, kSettingKinds>&    live   = result.live[lane];
  std::array<double, kSettingKinds>& centre = result.centre[lane];
  std::array<double, kSettingKinds>& error  = result.lane[lane];
  uint32_t                           rx     = apb_.lane_rd(lane, PK_LN_LIVE_RX);
  live[kReadPhase]   = static_cast<int>(PK_LN_RX_PHASE(rx));
  live[kUpperCode]   = static_cast<int>(PK_LN_RX_UPPER(rx));
  live[kLowerCode]   = static_cast<int>(PK_LN_RX_LOWER(rx));
  centre[kReadPhase] = channel_->read_phase_centre(lane, timing_.rl, gate_);
  centre[kUpperCode] = channel_->upper_centre(lane);
  centre[kLowerCode] = channel_->lower_centre(lane);
  if (lane < kTxLanes) {
    live[kWritePhase]   = static_cast<int>(PK_LN_TX_PHASE(apb_.lane_rd(lane, PK_LN_LIVE_TX)));
    centre[kWritePhase] = channel_->write_phase_centre(lane);
  }
  for (int kind = 0; kind < kSettingKinds; ++kind) error[kind] = live[kind] - centre[kind];

  if (!((lanes >> lane) & 1u)) return;
  for (int kind = 0; kind < kSettingKinds; ++kind) {
    if (result.worst_lane[kind] < 0 || std::fabs(error[kind]) > result.worst[kind]) {
      result.worst[kind]      = std::fabs(error[kind]);
      result.worst_lane[kind] = lane;
    }
  }
}

TrainedError Harness::trained_error(uint32_t lanes) {
  TrainedError result;
  for (int lane = 0; lane < kRxLanes; ++lane) lane_error(lane, lanes, result);
  return result;
}

TrainedError Harness::check_trained(const char* test, uint32_t lanes, double steps, double codes,
                                    const LaneStep& after_lane) {
  static const char* const names[kSettingKinds] = {"read phase", "write phase", "upper threshold",
                                                   "lower threshold"};
  static const SettingKind order[kSettingKinds] = {kReadPhase, kUpperCode, kLowerCode,
                                                   kWritePhase};
  TrainedError result;
  for (int lane = 0; lane < kRxLanes; ++lane) {
    lane_error(lane, lanes, result);
    for (SettingKind kind : order) {
      if (!((lanes >> lane) & 1u) || (kind == kWritePhase && lane >= kTxLanes)) continue;
      double limit = (kind == kReadPhase || kind == kWritePhase) ? steps : codes;
      check(std::fabs(result.lane[lane][kind]) <= limit, "%s: lane %d %s %d, centre %.1f", test,
            lane, names[kind], result.live[lane][kind], result.centre[lane][kind]);
    }
    if (after_lane) after_lane(lane, result);
  }
  return result;
}

// ============================================================================
// Eye state
// ============================================================================
bool Harness::rx_open(int lane, const AfeCodes& codes) {
  // The whole-UI part of the phase is the slice's alignment, so the position
  // nearest the centre is assumed and a wrong position shows as bad data.
  double centre = channel_->read_phase_centre(lane, timing_.rl, gate_);
  int    pi     = codes.rx_pi[lane];
  long   pos    = std::lround((centre - pi) / 64.0);
  int    phase  = static_cast<int>(pos * 64 + pi);
  return channel_->rx_open(lane, phase, timing_.rl, gate_, codes.upper[lane], codes.lower[lane]);
}

bool Harness::tx_open(int lane, const AfeCodes& codes) {
  double centre = channel_->write_phase_centre(lane);
  int    pi     = codes.tx_pi[lane];
  long   delay  = std::lround((centre - pi) / 64.0);
  return channel_->tx_open(lane, static_cast<int>(delay * 64 + pi));
}

bool Harness::all_rx_open(const AfeCodes& codes) {
  for (int lane = 0; lane < kRxLanes; ++lane) {
    if (!((eye_mask_ >> lane) & 1u) && !rx_open(lane, codes)) return false;
  }
  return true;
}

bool Harness::all_tx_open(const AfeCodes& codes) {
  for (int lane = 0; lane < kTxLanes; ++lane) {
    if (!((eye_mask_ >> lane) & 1u) && !tx_open(lane, codes)) return false;
  }
  return true;
}

// ============================================================================
// Reporting
// ============================================================================
void Harness::fail(const char* format, ...) {
  char    text[1024];
  va_list args;
  va_start(args, format);
  std::vsnprintf(text, sizeof text, format, args);
  va_end(args);
  std::printf("ERROR @%llu: %s\n", static_cast<unsigned long long>(clock_), text);
  std::fflush(stdout);
  if (++errors_ >= config_.error_limit) throw TestAbort("error limit reached");
}

void Harness::note(const char* format, ...) {
  char    text[1024];
  va_list args;
  va_start(args, format);
  std::vsnprintf(text, sizeof text, format, args);
  va_end(args);
  std::printf("@%llu: %s\n", static_cast<unsigned long long>(clock_), text);
  std::fflush(stdout);
}

bool Harness::check(bool condition, const char* format, ...) {
  if (condition) return true;
  char    text[1024];
  va_list args;
  va_start(args, format);
  std::vsnprintf(text, sizeof text, format, args);
  va_end(args);
  fail("%s", text);
  return false;
}

void Harness::check_dram_errors() {
  const auto& events = dram_->errors();
  for (; dram_errors_seen_ < events.size(); ++dram_errors_seen_) {
    const DramEvent& event = events[dram_errors_seen_];
    fail("DRAM model: %s at clock %lld: %s", dram_error_name(event.kind),
         static_cast<long long>(event.clock), event.text.c_str());
  }
}

// ============================================================================
// In-flight invariant
// ============================================================================
// A burst protects the AFE codes of its lanes from the clock after its command
// entered the slice's delay line until its last sample, and its sampled
// intervals must lie past the settle time of any earlier change.
void Harness::add_flights(int op, int64_t clock) {
  const int64_t issue  = clock - timing_.cmd_delay + 1;
  const int     rl     = dram_->rl();
  const int     wl     = dram_->wl();
  const int     wcrcl  = dram_->wcrcl();
  const int     settle = timing_.settle;

  auto rx_span = [&](int lane, int64_t interval, int64_t& first, int64_t& last) {
    int     pi = codes_.rx_pi[lane];
    int64_t n0 = channel_->rx_sample_of(lane, 40 * interval, pi);
    int64_t n1 = channel_->rx_sample_of(lane, 40 * interval + 39, pi);
    first      = n0 / 40;
    last       = n1 / 40;
  };

  if (op == kOpRd || op == kOpRdtr) {
    int64_t first = INT64_MAX, last = INT64_MIN;
    for (int lane = 0; lane < kRxLanes; ++lane) {
      int64_t a, b;
      rx_span(lane, clock + rl, a, b);
      first = std::min(first, a);
      last  = std::max(last, b);
    }
    flights_.push_back(
        Flight{issue, last, first - settle + 1, last, (1u << kRxLanes) - 1, 0, op, clock});
    ++invariant_bursts_;
  } else if (op == kOpWr || op == kOpWrtr) {
    int64_t word = clock + wl - 1;
    flights_.push_back(
        Flight{issue, clock + wl, word - settle + 1, word + 1, 0, (1u << kTxLanes) - 1, op, clock});
    ++invariant_bursts_;
    if (op == kOpWr) {
      int64_t first = INT64_MAX, last = INT64_MIN;
      for (int lane = kDqLanes; lane < kRxLanes; ++lane) {
        int64_t a, b;
        rx_span(lane, clock + wl + wcrcl, a, b);
        first = std::min(first, a);
        last  = std::max(last, b);
      }
      uint32_t edc = ((1u << kEdcLanes) - 1) << kDqLanes;
      flights_.push_back(Flight{issue, last, first - settle + 1, last, edc, 0, op, clock});
    }
  }
}

void Harness::check_flights() {
  const int64_t   clock    = static_cast<int64_t>(clock_);
  const AfeCodes* previous = codes_at(clock - 1);
  if (!previous) return;

  uint32_t rx_changed = 0, tx_changed = 0;
  for (int lane = 0; lane < kRxLanes; ++lane) {
    if (!codes_.rx_equal(*previous, lane)) rx_changed |= 1u << lane;
  }
  for (int lane = 0; lane < kTxLanes; ++lane) {
    if (!codes_.tx_equal(*previous, lane)) tx_changed |= 1u << lane;
  }
  if (update_.active && update_.granted && (rx_changed || tx_changed)) {
    ++update_.change_clocks;
    before_swap_ = *previous;
    after_swap_  = codes_;
  }

  while (!flights_.empty() && flights_.front().end < clock && flights_.front().settle_to < clock) {
    flights_.pop_front();
  }
  if (!rx_changed && !tx_changed) return;

  static const char* names[] = {"NOP", "RD", "WR", "REF", "MRW", "RDTR", "WRTR", "7"};
  for (const Flight& flight : flights_) {
    bool in_flight = clock >= flight.start && clock <= flight.end;
    bool in_settle = clock >= flight.settle_from && clock <= flight.settle_to;
    if (!in_flight && !in_settle) continue;
    uint32_t rx_hit = rx_changed & flight.rx_lanes;
    uint32_t tx_hit = tx_changed & flight.tx_lanes;
    if (!rx_hit && !tx_hit) continue;
    fail(
        "in-flight: AFE code changed (rx lanes 0x%05x, tx lanes 0x%04x) %s the %s burst of "
        "DRAM clock %lld",
        rx_hit, tx_hit, in_flight ? "while in flight" : "within the settle time before",
        names[flight.op & 7], static_cast<long long>(flight.clock));
  }
}

// ============================================================================
// Update invariant
// ============================================================================
// Every request ends in a grant or in a withdrawal with the live codes kept.
// A tracking swap changes the codes in one clock at most. A granted window
// counts as a swap only when its codes changed, because a window that ends
// at its deadline or on an early acknowledge keeps live as it was.
void Harness::check_update() {
  const int64_t clock = static_cast<int64_t>(clock_);
  const bool    req   = phyupd_req();
  const bool    ack   = top_->dfi_phyupd_ack;

  if (req && !update_.active) {
    update_         = UpdateTrack();
    update_.active  = true;
    update_.type    = phyupd_type();
    update_.rise    = clock;
    update_.at_rise = codes_;
    ++update_requests_;
  }
  if (!update_.active) return;

  if (req && ack && !update_.granted) {
    update_.granted = true;
    update_.grant   = clock;
  }
  if (last_refresh_ >= update_.rise) update_.refresh_seen = true;
  if (req) return;

  // The request has fallen
  update_.active = false;
  if (update_.type != 0) return;

  if (update_.granted) {
    ++update_grants_;
    if (update_.change_clocks == 1) ++update_swaps_;
    check(update_.change_clocks <= 1,
          "update: tracking window from clock %lld changed AFE codes in %d clocks, not in one swap",
          static_cast<long long>(update_.rise), update_.change_clocks);
    if (expect_swap_valid_) {
      expect_swap_valid_ = false;
      for (int lane = 0; lane < kRxLanes; ++lane) {
        if (!((swap_rx_lanes_ >> lane) & 1u)) continue;
        check(codes_.rx_equal(expected_swap_, lane),
              "update: lane %d after the swap has rx pi %d thresholds %d/%d, shadow holds %d %d/%d",
              lane, codes_.rx_pi[lane], codes_.upper[lane], codes_.lower[lane],
              expected_swap_.rx_pi[lane], expected_swap_.upper[lane], expected_swap_.lower[lane]);
      }
      for (int lane = 0; lane < kTxLanes; ++lane) {
        if (!((swap_tx_lanes_ >> lane) & 1u)) continue;
        check(codes_.tx_equal(expected_swap_, lane),
              "update: lane %d after the swap has tx pi %d, shadow holds %d", lane,
              codes_.tx_pi[lane], expected_swap_.tx_pi[lane]);
      }
    }
  } else {
    ++update_timeouts_;
    // A verify gap may run while a request is pending, so codes are only
    // compared across requests that saw no refresh.
    if (!update_.refresh_seen) {
      check(codes_ == update_.at_rise,
            "update: withdrawn request from clock %lld changed the live AFE codes",
            static_cast<long long>(update_.rise));
    }
  }
}

void Harness::finish() {
  check_dram_errors();
  ctrl_->finish();
}

}  // namespace pk

// ============================================================================
// tb_upd.cpp : update controller testbench and reference checks
// ============================================================================

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <stdexcept>
#include <string>
#include <vector>

#include "Vpk_upd.h"
#include "verilated.h"

// ----------------------------------------------------------------------------
// Slice constants, from the interface specification
// ----------------------------------------------------------------------------
static const int RXL = 18;
static const int DQL = 16;

static const int OP_RD = 1;
static const int OP_WR = 2;

static const int TYPE_TRACK   = 0;
static const int TYPE_RETRAIN = 1;
static const int TYPE_SCAN    = 2;

static const int OWN_NONE = 0;
static const int OWN_THR  = 2;
static const int OWN_DFT  = 5;

static const int RXPH_RESET = 2560;
static const int THU_RESET  = 88;
static const int THL_RESET  = 40;
static const int TXPH_RESET = 512;

// Bucket ends that make the monitor's all-clear
static const int QUIET_DONE = 16;

// Event bits of upd_evt
static const int EV_TIMEOUT  = 0;
static const int EV_DEADLINE = 1;
static const int EV_STRAY    = 2;
static const int EV_ESCALATE = 3;
static const int EV_SWAP     = 4;

// ----------------------------------------------------------------------------
// Port access
// ----------------------------------------------------------------------------
template <std::size_t N>
static void put_bits(VlWide<N>& word, int bit, int width, uint32_t value) {
  for (int b = 0; b < width; b++) {
    const int pos = bit + b;
    const uint32_t mask = 1u << (pos & 31);
    if ((value >> b) & 1u) {
      word[pos >> 5] |= mask;
    } else {
      word[pos >> 5] &= ~mask;
    }
  }
}

template <std::size_t N>
static uint32_t get_bits(const VlWide<N>& word, int bit, int width) {
  uint32_t value = 0;
  for (int b = 0; b < width; b++) {
    const int pos = bit + b;
    value |= ((word[pos >> 5] >> (pos & 31)) & 1u) << b;
  }
  return value;
}

template <std::size_t N>
static void clear_wide(VlWide<N>& word) {
  for (std::size_t i = 0; i < N; i++) word[i] = 0;
}

template <typename T>
static void put_bits(T& word, int bit, int width, uint32_t value) {
  const uint64_t mask = ((1ull << width) - 1) << bit;
  word = (T)(((uint64_t)word & ~mask) | (((uint64_t)value << bit) & mask));
}

template <typename T>
static uint32_t get_bits(const T& word, int bit, int width) {
  return (uint32_t)(((uint64_t)word >> bit) & ((1ull << width) - 1));
}

// ----------------------------------------------------------------------------
// Settings of one lane
// ----------------------------------------------------------------------------
struct Lane {
  int rxph = RXPH_RESET;
  int thu  = THU_RESET;
  int thl  = THL_RESET;
  int txph = TXPH_RESET;
  bool operator==(const Lane& o) const {
    return rxph == o.rxph && thu == o.thu && thl == o.thl && txph == o.txph;
  }
  bool operator!=(const Lane& o) const { return !(*this == o); }
};

using Settings = std::array<Lane, RXL>;

struct Config {
  int settle        = 4;
  int cmd_delay     = 4;
  int rl            = 8;
  int wl            = 2;
  int wcrcl         = 4;
  int resp_timeout  = 40;
  int win_deadline  = 64;
  int ack_latency   = 4;
  int backoff       = 30;
  int min_interval  = 20;
  int retrain_limit = 2;
  int trfc          = 40;
  bool trk_en       = true;

  int pin_min() const { return cmd_delay + std::min(rl, wl); }
  int hold() const { return std::max(2, settle + 1 - pin_min()); }
  int quiet() const { return std::max(1, ack_latency); }
  int response() const { return std::max(1, resp_timeout); }
  int deadline() const { return std::max(1, win_deadline); }
};

// A burst in flight on the bench. The held clocks are those of the
// interface specification, section 8, with a symbol delay on the DQ lanes.
struct Burst {
  uint64_t issue;
  uint64_t pin;
  uint64_t held_dq;
  uint64_t held_edc;
  uint64_t frame;
  bool     write;
};

// ============================================================================
// Bench
// ============================================================================
class Bench {
 public:
  Bench(VerilatedContext* context, uint64_t seed)
      : ctx_(context), dut_(new Vpk_upd(context)), rng_(seed) {
    dut_->clk = 0;
    dut_->rst_n = 1;
    zero_inputs();
    apply_cfg();
    dut_->eval();
  }

  ~Bench() { dut_->final(); }

  // Every input starts at zero, whatever the random initial state
  void zero_inputs() {
    dut_->dfi_phyupd_ack = 0;
    dut_->cfg_settle = 0;
    dut_->cfg_cmd_delay = 0;
    dut_->cfg_rl = 0;
    dut_->cfg_wl = 0;
    dut_->cfg_resp_timeout = 0;
    dut_->cfg_win_deadline = 0;
    dut_->cfg_ack_latency = 0;
    dut_->cfg_backoff = 0;
    dut_->cfg_min_interval = 0;
    dut_->cfg_retrain_limit = 0;
    dut_->cfg_trk_en = 0;
    dut_->seq_owner = 0;
    dut_->seq_init_complete = 0;
    dut_->seq_train_active = 0;
    dut_->seq_retrain_done = 0;
    dut_->seq_gap_active = 0;
    dut_->seq_gap_start = 0;
    dut_->seq_lane_dead = 0;
    dut_->seq_restore = 0;
    dut_->aln_pin_busy = 0;
    // The busy model below already covers the issue clock
    dut_->seq_iss_valid = 0;
    dut_->seq_iss_op = 0;
    dut_->mon_retrain_req = 0;
    dut_->mon_all_clear = 0;
    dut_->reg_update_req = 0;
    dut_->reg_train_start = 0;
    dut_->reg_eye_start = 0;
    dut_->reg_ov_lane = 0;
    dut_->reg_ov_we_rx = 0;
    dut_->reg_ov_we_tx = 0;
    dut_->reg_ov_data = 0;
    dut_->reg_rs_gate = 0;
    dut_->thr_prb_rxph_en = 0;
    dut_->thr_prb_thu_en = 0;
    dut_->thr_prb_thl_en = 0;
    dut_->thr_prb_txph_en = 0;
    dut_->thr_ld = 0;
    dut_->tim_prb_rxph_en = 0;
    dut_->tim_prb_thu_en = 0;
    dut_->tim_prb_thl_en = 0;
    dut_->tim_prb_txph_en = 0;
    dut_->tim_prb_gate = 0;
    dut_->tim_prb_gate_en = 0;
    dut_->tim_ld = 0;
    dut_->eye_prb_rxph_en = 0;
    dut_->eye_prb_thu_en = 0;
    dut_->eye_prb_thl_en = 0;
    dut_->dft_prb_rxph_en = 0;
    dut_->dft_prb_thu_en = 0;
    dut_->dft_prb_thl_en = 0;
    dut_->dft_prb_txph_en = 0;
    dut_->dft_gap_done = 0;
    dut_->dft_sh_we_rxph = 0;
    dut_->dft_sh_we_thu = 0;
    dut_->dft_sh_we_thl = 0;
    dut_->dft_sh_we_txph = 0;
    dut_->dft_rollback = 0;
    clear_wide(dut_->reg_rs_rxph);
    clear_wide(dut_->reg_rs_thu);
    clear_wide(dut_->reg_rs_thl);
    clear_wide(dut_->reg_rs_txph);
    clear_wide(dut_->thr_prb_rxph);
    clear_wide(dut_->thr_prb_thu);
    clear_wide(dut_->thr_prb_thl);
    clear_wide(dut_->thr_prb_txph);
    clear_wide(dut_->tim_prb_rxph);
    clear_wide(dut_->tim_prb_thu);
    clear_wide(dut_->tim_prb_thl);
    clear_wide(dut_->tim_prb_txph);
    clear_wide(dut_->eye_prb_rxph);
    clear_wide(dut_->eye_prb_thu);
    clear_wide(dut_->eye_prb_thl);
    clear_wide(dut_->dft_prb_rxph);
    clear_wide(dut_->dft_prb_thu);
    clear_wide(dut_->dft_prb_thl);
    clear_wide(dut_->dft_prb_txph);
    clear_wide(dut_->dft_sh_rxph);
    clear_wide(dut_->dft_sh_thu);
    clear_wide(dut_->dft_sh_thl);
    clear_wide(dut_->dft_sh_txph);
  }


  // --------------------------------------------------------------------------
  // Stimulus interface
  // --------------------------------------------------------------------------
  int rand_int(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng_); }
  bool chance(double p) { return std::uniform_real_distribution<double>(0, 1)(rng_) < p; }

  uint64_t now() const { return t_; }
  int errors() const { return errors_; }
  Config& cfg() { return cfg_; }
  void apply() { apply_cfg(); }

  void fail(const std::string& what) {
    if (errors_ < 20) {
      std::printf("ERROR clock %llu: %s\n", (unsigned long long)t_, what.c_str());
    }
    errors_++;
  }

  void check(bool ok, const std::string& what) {
    if (!ok) fail(what);
  }

  // Controller behaviour
  enum class Answer { Prompt, Never, After };
  void answer(Answer mode, int delay = 1, int after = 0) {
    answer_ = mode;
    ack_delay_ = std::max(0, std::min(delay, cfg_.quiet()));
    ack_after_ = after;
  }
  // Acknowledge dropped in the first clock with the request low
  void fast_drop(bool on) { fast_drop_ = on; }
  // Rule breaking: acknowledge dropped after n granted clocks, or held n
  // clocks longer than its latency allows
  void drop_early(int n) { drop_early_ = n; }
  void stick(int n) { stick_ = n; }
  void traffic(double p) { traffic_ = p; }
  void break_rule5(bool on) { break_rule5_ = on; }
  void refresh_rate(double p) { ref_rate_ = p; }

  // One-clock pulses for the next clock
  void update_req() { pulse_update_ = true; }
  void train_start() { pulse_train_ = true; }
  void eye_start() { pulse_eye_ = true; }
  void override_rx(int lane, int rxph, int thu, int thl) {
    ov_lane_ = lane;
    ov_rx_ = true;
    ov_data_ = (uint32_t)rxph | ((uint32_t)thu << 16) | ((uint32_t)thl << 24);
  }
  void override_tx(int lane, int txph) {
    ov_lane_ = lane;
    ov_tx_ = true;
    ov_data_ = (uint32_t)txph;
  }
  void rollback(uint32_t lanes) { rollback_ = lanes; }
  void tracker_step(int lane, int rxph) {
    step_lane_ = lane;
    step_rxph_ = rxph;
  }
  void ref() { force_ref_ = true; }

  // Monitor
  void alarm(bool on) { alarm_ = on; }
  void all_clear(bool on) { all_clear_ = on; }

  // The all-clear from a model of the monitor's quiet count in place of
  // all_clear(), with buckets of 2^log2 clocks
  void monitor_model(int log2) {
    model_on_ = true;
    model_bucket_ = 1 << log2;
    model_wait_ = true;
    model_quiet_ = 0;
  }

  // Sequencer job length after a retrain or scan grant
  void job_length(int clocks) { job_len_ = clocks; }

  // --------------------------------------------------------------------------
  // Observations
  // --------------------------------------------------------------------------
  bool req() const { return dut_->dfi_phyupd_req; }
  int type() const { return dut_->dfi_phyupd_type; }
  bool ack() const { return ack_; }
  int retrain_state() const { return dut_->upd_retrain_state; }
  int swaps() const { return swaps_; }
  int timeouts() const { return timeouts_; }
  int deadlines() const { return deadlines_; }
  int strays() const { return strays_; }
  int escalations() const { return escalations_; }
  int retrains_done() const { return retrains_done_; }
  bool model_all_clear() const { return model_quiet_ == QUIET_DONE; }
  bool heard() const { return !model_wait_; }
  uint64_t report_at() const { return report_at_; }
  uint64_t restart_at() const { return restart_at_; }
  int ref_count() const { return ref_count_; }
  bool clear_in_run() const { return clear_in_run_; }
  void forget_clear_in_run() { clear_in_run_ = false; }
  int withdrawals() const { return withdrawals_; }
  int windows() const { return windows_; }
  // The request of the clock about to run may not be observed yet
  uint64_t last_rise() const { return (req() && !req_q_) ? t_ : last_rise_; }
  const Settings& live() const { return live_; }
  const Settings& shadow() const { return shadow_; }
  const Settings& prev() const { return prev_; }

  Lane afe(int l) const {
    Lane s;
    s.rxph = (int)(get_bits(dut_->afe_rx_pi, 6 * l, 6) | (get_bits(dut_->upd_rx_pos, 7 * l, 7) << 6));
    s.thu = (int)get_bits(dut_->afe_thr_upper, 7 * l, 7);
    s.thl = (int)get_bits(dut_->afe_thr_lower, 7 * l, 7);
    s.txph = l < DQL ? (int)(get_bits(dut_->afe_tx_pi, 6 * l, 6) |
                             (get_bits(dut_->upd_tx_dly, 4 * l, 4) << 6))
                     : TXPH_RESET;
    return s;
  }

  Lane dut_live(int l) const {
    Lane s;
    s.rxph = (int)get_bits(dut_->upd_live_rxph, 13 * l, 13);
    s.thu = (int)get_bits(dut_->upd_live_thu, 7 * l, 7);
    s.thl = (int)get_bits(dut_->upd_live_thl, 7 * l, 7);
    s.txph = l < DQL ? (int)get_bits(dut_->upd_live_txph, 10 * l, 10) : TXPH_RESET;
    return s;
  }

  Lane dut_shadow(int l) const {
    Lane s;
    s.rxph = (int)get_bits(dut_->upd_shadow_rxph, 13 * l, 13);
    s.thu = (int)get_bits(dut_->upd_shadow_thu, 7 * l, 7);
    s.thl = (int)get_bits(dut_->upd_shadow_thl, 7 * l, 7);
    s.txph = l < DQL ? (int)get_bits(dut_->upd_shadow_txph, 10 * l, 10) : TXPH_RESET;
    return s;
  }

  Lane dut_prev(int l) const {
    Lane s;
    s.rxph = (int)get_bits(dut_->upd_prev_rxph, 13 * l, 13);
    s.thu = (int)get_bits(dut_->upd_prev_thu, 7 * l, 7);
    s.thl = (int)get_bits(dut_->upd_prev_thl, 7 * l, 7);
    s.txph = l < DQL ? (int)get_bits(dut_->upd_prev_txph, 10 * l, 10) : TXPH_RESET;
    return s;
  }

  // --------------------------------------------------------------------------
  // Time
  // --------------------------------------------------------------------------
  void run(int clocks) {
    for (int i = 0; i < clocks; i++) step();
  }

  // Run until cond holds, failing after limit clocks
  bool run_until(const std::function<bool()>& cond, int limit, const std::string& what) {
    for (int i = 0; i < limit; i++) {
      if (cond()) return true;
      step();
    }
    if (cond()) return true;
    fail("timed out waiting for " + what);
    return false;
  }

  void reset(int clocks) {
    dut_->rst_n = 0;
    in_reset_ = true;
    for (int i = 0; i < clocks; i++) step();
    dut_->rst_n = 1;
    in_reset_ = false;
    live_.fill(Lane());
    shadow_.fill(Lane());
    prev_.fill(Lane());
    req_hist_.assign(16, false);
    ack_ = false;
    bursts_.clear();
    gap_left_ = 0;
    gap_start_ = false;
    mc_rfc_ = 0;
    job_left_ = -1;
    rise_live_ = live_;
    init_complete_ = false;
    expect_stray_ = 0;
    quiet_ = 0;
    req_q_ = false;
    ack_q_ = false;
    tail_ = false;
    granted_ = false;
    afe_expect_.fill(Lane());
    probe_on_.fill(false);
    last_change_.fill(UINT64_MAX);
  }

  // Restore load of every lane, then init complete
  void bring_up(const Settings& values, int gate) {
    for (int l = 0; l < RXL; l++) {
      put_bits(dut_->reg_rs_rxph, 13 * l, 13, values[l].rxph);
      put_bits(dut_->reg_rs_thu, 7 * l, 7, values[l].thu);
      put_bits(dut_->reg_rs_thl, 7 * l, 7, values[l].thl);
      if (l < DQL) put_bits(dut_->reg_rs_txph, 10 * l, 10, values[l].txph);
    }
    dut_->reg_rs_gate = gate;
    restore_ = true;
    step();
    live_ = values;
    shadow_ = values;
    prev_ = values;
    run(2);
    check(dut_->upd_gate == gate, "gate delay not restored");
    for (int l = 0; l < RXL; l++) {
      check(afe(l) == values[l], "AFE outputs not at the restored settings");
    }
    init_complete_ = true;
    run(2);
  }

  // --------------------------------------------------------------------------
  // One clock
  // --------------------------------------------------------------------------
  void step() {
    drive();
    dut_->clk = 0;
    dut_->eval();
    if (trace_) {
      std::printf("%6llu req %d type %d ack %d busy %05x gap %d swap %d evt %02x own %d rst %d\n",
                  (unsigned long long)t_, dut_->dfi_phyupd_req, dut_->dfi_phyupd_type, ack_,
                  busy_now_, dut_->seq_gap_active, dut_->upd_swap_evt, dut_->upd_evt,
                  dut_->upd_bus_own, dut_->rst_n);
    }
    observe();
    dut_->clk = 1;
    dut_->eval();
    t_++;
    clear_pulses();
    if (ctx_->gotFinish() || ctx_->gotError()) {
      fail("simulation stopped by an assertion");
      throw std::runtime_error("assertion");
    }
  }

 private:
  // --------------------------------------------------------------------------
  // Inputs of this clock
  // --------------------------------------------------------------------------
  void apply_cfg() {
    dut_->cfg_settle = cfg_.settle;
    dut_->cfg_cmd_delay = cfg_.cmd_delay;
    dut_->cfg_rl = cfg_.rl;
    dut_->cfg_wl = cfg_.wl;
    dut_->cfg_resp_timeout = cfg_.resp_timeout;
    dut_->cfg_win_deadline = cfg_.win_deadline;
    dut_->cfg_ack_latency = cfg_.ack_latency;
    dut_->cfg_backoff = cfg_.backoff;
    dut_->cfg_min_interval = cfg_.min_interval;
    dut_->cfg_retrain_limit = cfg_.retrain_limit;
    dut_->cfg_trk_en = cfg_.trk_en;
  }

  // A delay of zero answers the request in its own clock
  bool seen_req(bool req_now) const { return ack_delay_ == 0 ? req_now : req_hist_[ack_delay_ - 1]; }

  void drive() {
    const bool req_now = !in_reset_ && dut_->dfi_phyupd_req;

    // Controller acknowledge: a delayed copy of the request, gated by
    // the controller's will to grant
    if (in_reset_) {
      want_ = false;
      seen_ = 0;
    } else {
      const bool seen = seen_req(req_now);
      seen_ = seen ? seen_ + 1 : 0;
      if (!ack_) {
        want_ = answer_ == Answer::Prompt || (answer_ == Answer::After && seen_ > ack_after_);
      }
    }
    bool ack = !in_reset_ && want_ && seen_req(req_now) && (!fast_drop_ || req_now);
    held_ = (ack && req_now) ? held_ + 1 : 0;
    if (drop_early_ > 0 && held_ > drop_early_) ack = false;
    if (raw_ack_ && !ack && stick_ > 0 && !in_reset_) stuck_ = stick_;
    raw_ack_ = ack;
    if (stuck_ > 0) {
      ack = true;
      stuck_--;
    }
    ack_ = ack;
    dut_->dfi_phyupd_ack = ack_;

    // Controller commands, never while its acknowledge is high unless the
    // test breaks rule H5, and never inside its own tRFC
    int op = 0;
    bool refresh = false;
    if (!in_reset_ && init_complete_ && mc_rfc_ == 0) {
      if (force_ref_ && !ack_) {
        refresh = true;
      } else if (!ack_ && chance(ref_rate_)) {
        refresh = true;
      } else if ((!ack_ && chance(traffic_)) || (ack_ && break_rule5_)) {
        op = chance(0.5) ? OP_RD : OP_WR;
      }
    }
    if (refresh) {
      mc_rfc_ = cfg_.trfc;
      gap_next_ = true;
      force_ref_ = false;
    }
    if (op != 0) {
      Burst b;
      const uint64_t c = t_ + cfg_.cmd_delay;
      const int gate = dut_->upd_gate;
      b.issue = t_;
      b.write = op == OP_WR;
      b.pin = c + (b.write ? cfg_.wl : cfg_.rl);
      if (b.write) {
        const uint64_t crc = c + cfg_.wl + cfg_.wcrcl;
        b.frame = std::max<uint64_t>(crc + gate - cfg_.rl, c + 1);
        b.held_dq = c + cfg_.wl + 3;
        b.held_edc = std::max<uint64_t>(crc + 1, b.frame - 5);
      } else {
        b.frame = c + std::max(gate, 1);
        b.held_dq = std::max<uint64_t>(c + cfg_.rl + 1, b.frame - 5);
        b.held_edc = b.held_dq;
      }
      bursts_.push_back(b);
    }

    // Pin busy bits from the issue clock on, this clock included, up to two
    // clocks before the last held clock
    uint32_t busy = 0;
    for (const Burst& b : bursts_) {
      if (b.issue <= t_ && t_ + 2 <= b.held_dq) busy |= (1u << DQL) - 1;
      if (b.issue <= t_ && t_ + 2 <= b.held_edc) busy |= 3u << DQL;
    }
    dut_->aln_pin_busy = busy;
    busy_now_ = busy;

    // Refresh gap as the sequencer shows it, from the clock after the REF
    dut_->seq_gap_active = gap_left_ > 0;
    dut_->seq_gap_start = gap_start_;

    // Sequencer job
    dut_->seq_retrain_done = job_left_ == 0;
    dut_->seq_init_complete = init_complete_;
    dut_->seq_train_active = job_left_ > 0;
    dut_->seq_owner = owner_;
    dut_->seq_restore = restore_;

    // Monitor and registers
    dut_->mon_retrain_req = alarm_;
    dut_->mon_all_clear = model_on_ ? model_quiet_ == QUIET_DONE : all_clear_;
    dut_->reg_update_req = pulse_update_;
    dut_->reg_train_start = pulse_train_;
    dut_->reg_eye_start = pulse_eye_;
    dut_->reg_ov_lane = ov_lane_;
    dut_->reg_ov_we_rx = ov_rx_;
    dut_->reg_ov_we_tx = ov_tx_;
    dut_->reg_ov_data = ov_data_;
    dut_->dft_rollback = rollback_;
    dut_->dft_sh_we_rxph = step_lane_ >= 0 ? 1u << step_lane_ : 0;
    if (step_lane_ >= 0) put_bits(dut_->dft_sh_rxph, 13 * step_lane_, 13, step_rxph_);
    dut_->thr_ld = thr_ld_;
  }

  void clear_pulses() {
    pulse_update_ = false;
    pulse_train_ = false;
    pulse_eye_ = false;
    ov_rx_ = false;
    ov_tx_ = false;
    rollback_ = 0;
    step_lane_ = -1;
    restore_ = false;
    thr_ld_ = false;
  }

 public:
  // Training load through the threshold engine's probes
  void train_load(const Settings& values, uint32_t lanes) {
    owner_ = OWN_THR;
    for (int l = 0; l < RXL; l++) {
      const bool on = (lanes >> l) & 1u;
      put_bits(dut_->thr_prb_rxph, 13 * l, 13, values[l].rxph);
      put_bits(dut_->thr_prb_thu, 7 * l, 7, values[l].thu);
      put_bits(dut_->thr_prb_thl, 7 * l, 7, values[l].thl);
      if (l < DQL) put_bits(dut_->thr_prb_txph, 10 * l, 10, values[l].txph);
      put_bits(dut_->thr_prb_rxph_en, l, 1, on);
      put_bits(dut_->thr_prb_thu_en, l, 1, on);
      put_bits(dut_->thr_prb_thl_en, l, 1, on);
      if (l < DQL) put_bits(dut_->thr_prb_txph_en, l, 1, on);
    }
    thr_ld_ = true;
    for (int l = 0; l < RXL; l++) {
      probe_on_[l] = (lanes >> l) & 1u;
      probe_val_[l] = values[l];
    }
    step();
    probe_on_.fill(false);
    for (int l = 0; l < RXL; l++) {
      if ((lanes >> l) & 1u) {
        live_[l] = values[l];
        shadow_[l] = values[l];
        prev_[l] = values[l];
      }
    }
    dut_->thr_prb_rxph_en = 0;
    dut_->thr_prb_thu_en = 0;
    dut_->thr_prb_thl_en = 0;
    dut_->thr_prb_txph_en = 0;
    owner_ = OWN_NONE;
  }

  // Tracker probe of one lane's read phase
  void probe(int lane, int rxph, bool on) {
    owner_ = on ? OWN_DFT : OWN_NONE;
    put_bits(dut_->dft_prb_rxph, 13 * lane, 13, rxph);
    put_bits(dut_->dft_prb_rxph_en, lane, 1, on);
    probe_on_[lane] = on;
    probe_val_[lane] = live_[lane];
    probe_val_[lane].rxph = rxph;
  }

  uint32_t busy_now() const { return busy_now_; }

 private:
  // --------------------------------------------------------------------------
  // Checks of this clock, against the interface and protocol specifications
  // --------------------------------------------------------------------------
  void observe() {
    if (in_reset_) {
      check(!dut_->dfi_phyupd_req, "request high in reset");
      for (int l = 0; l < RXL; l++) check(afe(l) == Lane(), "AFE outputs not at reset values");
      step_models();
      return;
    }

    const bool req = dut_->dfi_phyupd_req;
    const bool swap = dut_->upd_swap_evt;
    const int evt = dut_->upd_evt;

    // Events are registered, so they describe the previous clock
    if ((evt >> EV_SWAP) & 1) swaps_++;
    if ((evt >> EV_TIMEOUT) & 1) timeouts_++;
    if ((evt >> EV_DEADLINE) & 1) deadlines_++;
    if ((evt >> EV_ESCALATE) & 1) escalations_++;
    if ((evt >> EV_STRAY) & 1) strays_++;
    check(((evt >> EV_STRAY) & 1) == expect_stray_, "stray acknowledge flag wrong");

    // Release tail and stray acknowledge (rules H2 and H3)
    const bool fell = req_q_ && !req;
    bool tail_ok;
    if (fell) {
      since_fall_ = 0;
      tail_ok = granted_ && ack_q_ && ack_;
    } else {
      since_fall_++;
      tail_ok = tail_ && ack_ && since_fall_ < cfg_.quiet();
    }
    tail_ = !req && tail_ok;
    expect_stray_ = ack_ && !req && !tail_ok;

    // Rule H1 at every rising request
    if (req && !req_q_) {
      check(quiet_ >= cfg_.quiet(), "request rose before ACK_LATENCY quiet clocks");
      check(dut_->dfi_phyupd_type != 3, "request type 3");
      last_rise_ = t_;
      rise_live_ = live_;
      req_age_ = 0;
      swapped_ = false;
      granted_ = false;
      if (dut_->dfi_phyupd_type == TYPE_TRACK) {
        check(!gap_was_active_, "tracking request raised in a refresh gap");
      }
    }
    if (req && req_q_) check(dut_->dfi_phyupd_type == type_q_, "type changed while request high");

    // A retrain or eye scan runs from the clock after its grant while its
    // request is high
    running_ = req && granted_ && grant_type_ != TYPE_TRACK;

    // Grant and windows
    if (req && ack_ && !granted_) {
      granted_ = true;
      grant_at_ = t_;
      grant_type_ = dut_->dfi_phyupd_type;
      if (grant_type_ != TYPE_TRACK) job_left_ = job_len_;
      check(req_age_ < (uint64_t)cfg_.response(), "grant after the response timeout");
    }
    if (req && !granted_) {
      check(req_age_ < (uint64_t)cfg_.response(), "request held past the response timeout");
    }
    if (req) req_age_++;

    // Settings store against the reference copies
    for (int l = 0; l < RXL; l++) {
      check(dut_live(l) == live_[l], "live differs from the reference, lane " + std::to_string(l));
      check(dut_prev(l) == prev_[l], "previous differs from the reference, lane " + std::to_string(l));
      check(dut_shadow(l) == shadow_[l], "shadow differs from the reference, lane " + std::to_string(l));
    }

    // AFE codes: the registered probe or live, never under a burst in flight
    for (int l = 0; l < RXL; l++) {
      const Lane now = afe(l);
      check(now == afe_expect_[l], "AFE code of lane " + std::to_string(l) + " not probe or live");
      if (now != afe_q_[l] && seen_afe_) afe_changed(l);
      afe_q_[l] = now;
      afe_expect_[l] = probe_on_[l] ? probe_val_[l] : live_[l];
    }
    seen_afe_ = true;

    if (swap) {
      check(req && granted_ && grant_type_ == TYPE_TRACK, "swap outside a tracking grant");
      check(busy_now_ == 0, "swap with a lane busy");
      check(!swapped_, "two swaps in one window");
      swapped_ = true;
      swap_at_ = t_;
      apply_swap();
    }

    // End of a request: grant and swap, or old settings kept
    if (fell) {
      if (granted_ && grant_type_ == TYPE_TRACK && swapped_) {
        windows_++;
        check(t_ == swap_at_ + 1 + (uint64_t)cfg_.hold(), "request not held H clocks after swap");
      } else if (granted_ && grant_type_ != TYPE_TRACK) {
        retrains_done_++;
        check(job_done_at_ + 1 == t_, "retrain request not dropped after the job");
      } else {
        if (!granted_) withdrawals_++;
        check(live_ == rise_live_ || rolled_since_rise_, "live changed by a request without a swap");
        if (granted_) {
          check(t_ - grant_at_ <= (uint64_t)cfg_.deadline() + 1, "window past its deadline");
        }
      }
      rolled_since_rise_ = false;
    }

    // Writes of this clock, in store priority order
    apply_writes();

    req_q_ = req;
    type_q_ = dut_->dfi_phyupd_type;
    ack_q_ = ack_;
    quiet_ = (!req && !ack_) ? quiet_ + 1 : 0;
    gap_was_active_ = dut_->seq_gap_active;
    step_models();
  }

  // The bench raises the busy bits in the issue clock, one clock sooner
  // than the alignment unit, so a burst holds its codes from issue + 2
  void afe_changed(int l) {
    const bool dq = l < DQL;
    for (const Burst& b : bursts_) {
      const uint64_t held = dq ? b.held_dq : b.held_edc;
      if (b.issue + 2 <= t_ && t_ <= held) {
        fail("AFE code of lane " + std::to_string(l) + " changed under a burst in flight");
      }
    }
    last_change_[l] = t_;
  }

  void apply_swap() {
    for (int l = 0; l < RXL; l++) {
      prev_[l] = live_[l];
      live_[l] = shadow_[l];
    }
  }

  void apply_writes() {
    // Rollback, then override or tracker step on shadow
    for (int l = 0; l < RXL; l++) {
      if ((dut_->dft_rollback >> l) & 1u) {
        live_[l] = prev_[l];
        shadow_[l] = prev_[l];
        rolled_since_rise_ = true;
      }
    }
    if (dut_->dft_sh_we_rxph != 0) {
      const int l = step_lane_;
      const bool rolled = (dut_->dft_rollback >> l) & 1u;
      if (!rolled && !(dut_->reg_ov_we_rx && dut_->reg_ov_lane == l)) shadow_[l].rxph = step_rxph_;
    }
    if (dut_->reg_ov_we_rx && dut_->reg_ov_lane < RXL) {
      Lane& s = shadow_[dut_->reg_ov_lane];
      s.rxph = ov_data_ & 0x1FFF;
      s.thu = (ov_data_ >> 16) & 0x7F;
      s.thl = (ov_data_ >> 24) & 0x7F;
    }
    if (dut_->reg_ov_we_tx && dut_->reg_ov_lane < DQL) {
      shadow_[dut_->reg_ov_lane].txph = ov_data_ & 0x3FF;
    }
  }

  // Bursts that reach a pin inside the settle time of their lane
  void step_models() {
    for (const Burst& b : bursts_) {
      if (b.pin == t_) {
        for (int l = 0; l < RXL; l++) {
          if (b.write && l >= DQL) continue;
          if (last_change_[l] != UINT64_MAX && t_ < last_change_[l] + (uint64_t)cfg_.settle) {
            fail("burst reached lane " + std::to_string(l) + " inside the settle time");
          }
        }
      }
    }
    while (!bursts_.empty() && bursts_.front().held_edc < t_ && bursts_.front().held_dq < t_ &&
           bursts_.front().frame < t_) {
      bursts_.pop_front();
    }

    // Controller history and refresh
    for (int k = (int)req_hist_.size() - 1; k > 0; k--) req_hist_[k] = req_hist_[k - 1];
    req_hist_[0] = !in_reset_ && dut_->dfi_phyupd_req;
    if (mc_rfc_ > 0) mc_rfc_--;
    gap_start_ = gap_next_;
    if (gap_next_) {
      gap_left_ = cfg_.trfc - 1;
      gap_next_ = false;
    } else if (gap_left_ > 0) {
      gap_left_--;
    }

    step_monitor();

    // Sequencer job
    if (job_left_ == 0) {
      job_done_at_ = t_;
      job_left_ = -1;
    } else if (job_left_ > 0) {
      job_left_--;
    }
  }

  // Monitor model after the interface specification, section 5.5, and the
  // retrain count of section 5.4 as the reference. A report is the framing
  // of a controller burst.
  void step_monitor() {
    if (!model_on_) return;
    const bool done = !in_reset_ && dut_->seq_retrain_done;
    const bool hard = in_reset_ || done || !init_complete_;
    const bool alarm = !in_reset_ && dut_->mon_retrain_req;
    const bool clear = model_quiet_ == QUIET_DONE;
    bool report = false;
    for (const Burst& b : bursts_) {
      if (b.frame == t_) report = true;
    }

    if (clear && running_) clear_in_run_ = true;
    if (in_reset_) {
      ref_count_ = 0;
    } else if (clear && !running_) {
      ref_count_ = 0;
    } else if (done && running_ && grant_type_ == TYPE_RETRAIN) {
      ref_count_ = std::min(ref_count_ + 1, 15);
    }

    const bool restart = hard || alarm || model_wait_;
    if (hard) {
      model_wait_ = true;
    } else if (report && model_wait_) {
      model_wait_ = false;
      report_at_ = t_;
    }
    if (restart) {
      model_quiet_ = 0;
      restart_at_ = t_;
    } else if (t_ % model_bucket_ == (uint64_t)model_bucket_ - 1 && model_quiet_ < QUIET_DONE) {
      model_quiet_++;
    }
  }

  bool                     trace_ = std::getenv("UPD_TRACE") != nullptr;
  VerilatedContext*        ctx_;
  std::unique_ptr<Vpk_upd> dut_;
  std::mt19937_64          rng_;
  Config                   cfg_;
  uint64_t                 t_ = 0;
  int                      errors_ = 0;
  bool                     in_reset_ = false;

  // Controller
  Answer            answer_ = Answer::Prompt;
  int               ack_delay_ = 1;
  int               ack_after_ = 0;
  bool              want_ = false;
  bool              fast_drop_ = false;
  int               drop_early_ = 0;
  int               stick_ = 0;
  int               stuck_ = 0;
  int               held_ = 0;
  bool              raw_ack_ = false;
  int               seen_ = 0;
  bool              ack_ = false;
  double            traffic_ = 0.0;
  bool              break_rule5_ = false;
  double            ref_rate_ = 0.0;
  bool              force_ref_ = false;
  int               mc_rfc_ = 0;
  std::vector<bool> req_hist_ = std::vector<bool>(16, false);

  // Lanes and refresh
  std::deque<Burst> bursts_;
  uint32_t          busy_now_ = 0;
  int               gap_left_ = 0;
  bool              gap_next_ = false;
  bool              gap_start_ = false;
  bool              gap_was_active_ = false;

  // Sequencer and registers
  bool     init_complete_ = false;
  int      owner_ = OWN_NONE;
  int      job_len_ = 30;
  int      job_left_ = -1;
  uint64_t job_done_at_ = 0;
  bool     restore_ = false;
  bool     thr_ld_ = false;
  bool     alarm_ = false;
  bool     all_clear_ = false;
  bool     running_ = false;

  // Monitor model and reference retrain count
  bool     model_on_ = false;
  int      model_bucket_ = 1;
  bool     model_wait_ = true;
  int      model_quiet_ = 0;
  uint64_t report_at_ = 0;
  uint64_t restart_at_ = 0;
  int      ref_count_ = 0;
  bool     clear_in_run_ = false;
  bool     pulse_update_ = false;
  bool     pulse_train_ = false;
  bool     pulse_eye_ = false;
  int      ov_lane_ = 0;
  bool     ov_rx_ = false;
  bool     ov_tx_ = false;
  uint32_t ov_data_ = 0;
  uint32_t rollback_ = 0;
  int      step_lane_ = -1;
  int      step_rxph_ = 0;

  // Reference state
  Settings live_{};
  Settings shadow_{};
  Settings prev_{};
  Settings rise_live_{};
  std::array<Lane, RXL>     afe_q_{};
  std::array<Lane, RXL>     afe_expect_{};
  std::array<Lane, RXL>     probe_val_{};
  std::array<bool, RXL>     probe_on_{};
  std::array<uint64_t, RXL> last_change_ = [] {
    std::array<uint64_t, RXL> a;
    a.fill(UINT64_MAX);
    return a;
  }();
  bool     seen_afe_ = false;
  bool     req_q_ = false;
  int      type_q_ = 0;
  bool     ack_q_ = false;
  int      quiet_ = 64;
  bool     granted_ = false;
  int      grant_type_ = 0;
  uint64_t grant_at_ = 0;
  bool     swapped_ = false;
  uint64_t swap_at_ = 0;
  uint64_t req_age_ = 0;
  bool     rolled_since_rise_ = false;
  bool     tail_ = false;
  int      since_fall_ = 0;
  int      expect_stray_ = 0;
  uint64_t last_rise_ = 0;

  // Counts
  int swaps_ = 0;
  int timeouts_ = 0;
  int deadlines_ = 0;
  int strays_ = 0;
  int escalations_ = 0;
  int retrains_done_ = 0;
  int withdrawals_ = 0;
  int windows_ = 0;
};

// ============================================================================
// Helpers
// ============================================================================
static Settings trained(Bench& b) {
  Settings s;
  for (int l = 0; l < RXL; l++) {
    s[l].rxph = b.rand_int(2400, 2800);
    s[l].thu = b.rand_int(70, 100);
    s[l].thl = b.rand_int(30, 55);
    s[l].txph = l < DQL ? b.rand_int(400, 600) : TXPH_RESET;
  }
  return s;
}

// Shadow override of lane l, one step away from live
static void nudge(Bench& b, int l) {
  const Lane& s = b.live()[l];
  b.override_rx(l, s.rxph + 1, s.thu, s.thl);
  b.step();
}

static bool wait_idle(Bench& b, int limit) {
  return b.run_until([&] { return !b.req() && !b.ack(); }, limit, "request low");
}

// ============================================================================
// Tests
// ============================================================================

// A tracking window: drain, swap in one clock, hold, release
static void test_window(Bench& b) {
  b.traffic(0.5);
  b.answer(Bench::Answer::Prompt, 2);
  for (int n = 0; n < 20; n++) {
    const int l = b.rand_int(0, RXL - 1);
    const Settings before = b.live();
    const int s0 = b.swaps();
    nudge(b, l);
    b.update_req();
    b.run_until([&] { return b.swaps() > s0; }, 400, "swap");
    b.check(b.live()[l].rxph == before[l].rxph + 1, "swap did not take the shadow");
    b.check(b.prev()[l] == before[l], "swap did not keep the previous value");
    wait_idle(b, 200);
    b.run(b.rand_int(0, 40));
    // A verify gap must pass before the next tracking request
    b.ref();
    b.run(b.cfg().trfc + 2);
  }
  b.check(b.windows() == 20, "not every window ended in a swap");
}

// H4: no grant, request withdrawn after RESP_TIMEOUT, retried after BACKOFF
static void test_timeout(Bench& b) {
  b.traffic(0.3);
  b.answer(Bench::Answer::Never);
  const Settings before = b.live();
  nudge(b, 3);
  b.update_req();
  b.run_until([&] { return b.req(); }, 200, "request");
  const uint64_t first = b.last_rise();
  b.run_until([&] { return b.timeouts() == 1; }, 400, "timeout");
  b.run_until([&] { return b.req(); }, 400, "retry");
  const uint64_t gap = b.last_rise() - first;
  const uint64_t least = b.cfg().resp_timeout + b.cfg().quiet() + b.cfg().backoff;
  b.check(gap >= least, "retry sooner than timeout, quiet interval and backoff");
  b.check(gap <= least + 4, "retry later than timeout, quiet interval and backoff");
  b.check(b.live() == before, "live changed without a grant");
  b.check(b.shadow()[3] != before[3], "shadow lost at a timeout");

  // A grant in the clock the timeout expires wins
  b.answer(Bench::Answer::After, 1, b.cfg().resp_timeout - 2);
  b.run_until([&] { return b.swaps() == 1; }, 600, "swap after a late grant");
}

// C1: late acknowledge of a withdrawn tracking request, alarm pending
static void test_late_ack_retrain(Bench& b) {
  b.traffic(0.3);
  b.job_length(40);
  b.cfg().retrain_limit = 15;
  b.apply();
  for (int n = 0; n < 6; n++) {
    b.answer(Bench::Answer::After, b.cfg().quiet(), 1000);
    nudge(b, n);
    b.update_req();
    b.run_until([&] { return b.req() && b.type() == TYPE_TRACK; }, 200, "tracking request");
    b.run(b.rand_int(1, 8));

    // The controller answers late, in the clock the alarm withdraws the
    // request, and holds the stale acknowledge for ACK_LATENCY clocks
    b.alarm(true);
    b.run(2);
    b.check(!b.req(), "tracking request not withdrawn for the retrain");
    b.answer(Bench::Answer::Prompt, b.cfg().quiet());
    b.run_until([&] { return b.req() && b.type() == TYPE_RETRAIN; }, 200, "retrain request");
    b.alarm(false);
    const int done = b.retrains_done();
    b.run_until([&] { return b.retrains_done() > done; }, 400, "retrain");
    wait_idle(b, 100);
    b.run_until([&] { return b.swaps() > n; }, 400, "swap of the withdrawn update");
    wait_idle(b, 100);
    b.ref();
    b.run(b.cfg().trfc + 2);
  }
  b.check(b.withdrawals() >= 6, "tracking requests not withdrawn");
  b.check(b.strays() >= 1, "late acknowledge not flagged");
}

// C2: alarm while a retrain or window releases, next request after the tail
static void test_tail_then_request(Bench& b) {
  b.traffic(0.3);
  b.job_length(30);
  b.cfg().retrain_limit = 15;
  b.apply();
  for (int n = 0; n < 8; n++) {
    b.answer(Bench::Answer::Prompt, b.rand_int(1, b.cfg().quiet()));
    b.alarm(true);
    b.run_until([&] { return b.req() && b.type() == TYPE_RETRAIN; }, 200, "retrain request");
    b.alarm(false);
    const int done = b.retrains_done();
    b.run_until([&] { return b.retrains_done() > done; }, 400, "retrain end");
    b.alarm(true);
    b.run_until([&] { return b.req(); }, 200, "next retrain request");
    b.alarm(false);
    const int next = b.retrains_done();
    b.run_until([&] { return b.retrains_done() > next; }, 400, "next retrain end");
    b.all_clear(true);
    b.step();
    b.all_clear(false);
    b.run(10);
  }
  b.check(b.strays() == 0, "release tail flagged");
}

// C3: windows with release tails of every legal length, and stray acks
static void test_release_tail(Bench& b) {
  b.traffic(0.2);
  for (int n = 0; n < 200; n++) {
    b.answer(Bench::Answer::Prompt, 1 + n % b.cfg().quiet());
    b.fast_drop(n % 7 == 3);
    nudge(b, n % RXL);
    b.update_req();
    b.run_until([&] { return b.swaps() > n; }, 400, "swap");
    wait_idle(b, 100);
    b.ref();
    b.run(b.cfg().trfc + 1);
  }
  b.check(b.strays() == 0, "release tail flagged as a stray acknowledge");
  b.check(b.windows() == 200, "windows lost");
}

// C4: an override after a swap waits for the verify gap, rollback exact
static void test_verify_first(Bench& b) {
  b.traffic(0.3);
  b.cfg().min_interval = 0;
  b.apply();
  for (int n = 0; n < 6; n++) {
    const int l = b.rand_int(0, RXL - 1);
    const Lane before = b.live()[l];
    const int s0 = b.swaps();
    nudge(b, l);
    b.update_req();
    b.run_until([&] { return b.swaps() > s0; }, 400, "swap");
    wait_idle(b, 100);

    // Second override, no refresh: no request may rise
    const Lane swapped = b.live()[l];
    b.override_rx(l, swapped.rxph + 5, swapped.thu, swapped.thl);
    b.step();
    b.update_req();
    const uint64_t from = b.now();
    b.run(200);
    b.check(!(b.last_rise() > from), "tracking request before the verify gap");

    // Verify gap rolls the lane back to the code before the first swap
    b.ref();
    b.run(4);
    b.run_until([&] { return (b.busy_now() >> l & 1u) == 0; }, 100, "idle lane");
    b.rollback(1u << l);
    b.step();
    b.check(b.live()[l] == before, "rollback did not restore the code before the swap");
    b.run(b.cfg().trfc);
    b.run_until([&] { return b.swaps() > s0 + 1; }, 400, "swap after the gap");
    wait_idle(b, 200);
    b.ref();
    b.run(b.cfg().trfc + 2);
  }
}

// C5: a controller that issues commands inside the window
static void test_swap_with_command(Bench& b) {
  b.traffic(0.2);
  b.break_rule5(true);
  nudge(b, 5);
  const Settings before = b.live();
  b.update_req();
  b.run_until([&] { return b.deadlines() == 1; }, 400, "deadline");
  b.check(b.swaps() == 0, "swap with commands in flight");
  b.check(b.live() == before, "live changed at a deadline");
  b.break_rule5(false);
  b.run_until([&] { return b.swaps() == 1; }, 600, "swap after the deadline");
}

// RESP_TIMEOUT 0 and WIN_DEADLINE 0 act as 1 (interface specification,
// section 9.9), with the bound checker watching. A request without a grant
// is high for exactly one clock, and a window ends at the first clock after
// the grant in which the lanes are busy.
static void test_zero_fields(Bench& b) {
  b.cfg().resp_timeout = 0;
  b.cfg().backoff = 4;
  b.apply();
  b.traffic(0.3);
  b.answer(Bench::Answer::Never);
  nudge(b, 2);
  b.update_req();
  for (int n = 1; n <= 5; n++) {
    b.run_until([&] { return b.req(); }, 200, "request");
    const uint64_t rise = b.now();
    b.run_until([&] { return !b.req(); }, 10, "withdrawal");
    b.check(b.now() - rise == 1, "request without a grant high for other than one clock");
    b.run(2);
    b.check(b.timeouts() == n, "timeout not flagged");
  }

  // An acknowledge in the one clock of the request is a grant
  b.answer(Bench::Answer::Prompt, 0);
  b.cfg().ack_latency = 1;
  b.apply();
  b.run_until([&] { return b.swaps() == 1; }, 200, "swap with RESP_TIMEOUT 0");
  wait_idle(b, 100);
  b.ref();
  b.run(b.cfg().trfc + 2);

  // WIN_DEADLINE 0 with ACK_LATENCY 0 and an acknowledge at once: reads in
  // every clock reach the deadline, an idle controller gets the swap
  b.cfg().resp_timeout = 40;
  b.cfg().win_deadline = 0;
  b.cfg().ack_latency = 0;
  b.apply();
  b.traffic(1.0);
  nudge(b, 4);
  b.update_req();
  b.run_until([&] { return b.deadlines() == 2; }, 400, "two deadlines with reads in every clock");
  b.check(b.swaps() == 1, "swap with reads in every clock");
  b.traffic(0.0);
  b.run_until([&] { return b.swaps() == 2; }, 400, "swap with WIN_DEADLINE 0 and no reads");
  wait_idle(b, 100);
  b.check(b.deadlines() >= 2, "deadline count lost");
}

// C9 and the hold rule over latency settings
static void test_hold_settle(Bench& b) {
  const int sets[][4] = {{8, 1, 4, 6}, {15, 1, 4, 5}, {4, 4, 8, 2}, {12, 2, 5, 4}, {6, 3, 4, 3}};
  int n = 0;
  for (const auto& s : sets) {
    b.cfg().settle = s[0];
    b.cfg().cmd_delay = s[1];
    b.cfg().rl = s[2];
    b.cfg().wl = s[3];
    b.apply();
    b.traffic(0.6);
    for (int k = 0; k < 10; k++) {
      b.answer(Bench::Answer::Prompt, 1 + k % b.cfg().quiet());
      b.fast_drop(k % 2 == 0);
      nudge(b, (n + k) % RXL);
      b.update_req();
      b.run_until([&] { return b.swaps() > n; }, 400, "swap");
      n++;
      wait_idle(b, 100);
      b.ref();
      b.run(b.cfg().trfc + 2);
    }
  }
}

// Retrain request within its bound of the crossing, from every state
static void test_retrain_bound(Bench& b) {
  b.cfg().retrain_limit = 15;
  b.apply();
  b.traffic(0.4);
  b.job_length(20);
  const int bound = b.cfg().win_deadline + b.cfg().hold() + 2 * b.cfg().quiet() + 4;
  int worst = 0;
  for (int n = 0; n < 60; n++) {
    b.answer(n % 3 == 0 ? Bench::Answer::Never : Bench::Answer::Prompt, 1 + n % b.cfg().quiet());
    nudge(b, n % RXL);
    b.update_req();
    b.run(b.rand_int(0, 60));
    const uint64_t cross = b.now();
    b.alarm(true);
    b.run_until([&] { return b.req() && b.type() == TYPE_RETRAIN && b.last_rise() >= cross; },
                bound + 2, "retrain request within its bound");
    worst = std::max(worst, (int)(b.last_rise() - cross));
    b.alarm(false);
    b.answer(Bench::Answer::Prompt, 1);
    const int done = b.retrains_done();
    b.run_until([&] { return b.retrains_done() > done; }, 400, "retrain end");
    wait_idle(b, 100);
    b.ref();
    b.run(b.cfg().trfc + 2);
    b.all_clear(true);
    b.step();
    b.all_clear(false);
  }
  b.check(worst <= bound, "retrain request later than its bound");
  std::printf("retrain request at most %d clocks after the crossing, bound %d\n", worst, bound);
}

// Escalation stops at RETRAIN_LIMIT and restarts after an alarm-free window
static void test_escalation(Bench& b) {
  b.answer(Bench::Answer::Prompt, 1);
  b.job_length(20);
  for (int n = 0; n < b.cfg().retrain_limit; n++) {
    b.alarm(true);
    b.run_until([&] { return b.retrains_done() > n; }, 400, "retrain");
    b.alarm(false);
    wait_idle(b, 100);
    b.run(5);
  }
  b.alarm(true);
  b.run(4);
  b.check(b.escalations() == 1, "escalation not stopped at RETRAIN_LIMIT");
  b.check(b.retrain_state() == 3, "retrain state not escalation stopped");
  b.run(200);
  b.check(b.retrains_done() == b.cfg().retrain_limit, "retrain after escalation stopped");
  b.alarm(false);
  b.all_clear(true);
  b.step();
  b.all_clear(false);
  b.run(2);
  b.check(b.retrain_state() == 0, "escalation not cleared by an alarm-free window");
  b.alarm(true);
  b.run_until([&] { return b.retrains_done() > b.cfg().retrain_limit; }, 400, "retrain after clear");
  b.alarm(false);

  // A software retrain goes whatever the count
  wait_idle(b, 100);
  b.train_start();
  b.run_until([&] { return b.retrains_done() > b.cfg().retrain_limit + 1; }, 400, "software retrain");
}

// Retrains several alarm windows long, with the monitor modelled from the
// interface specification. Its all-clear rises inside each retrain, which
// must not clear the count. The expected escalation comes from the
// reference count.
static void test_escalation_long_retrain(Bench& b) {
  const int log2 = 4;
  const int bucket = 1 << log2;
  const int earliest = (QUIET_DONE - 1) * bucket + 2;
  const int latest = QUIET_DONE * bucket + 1;
  const int job = 6 * QUIET_DONE * bucket;
  const int limit = 3;
  b.cfg().retrain_limit = limit;
  b.apply();
  b.traffic(0.4);
  b.answer(Bench::Answer::Prompt, 1);
  b.job_length(job);
  b.monitor_model(log2);
  b.run_until([&] { return b.model_all_clear(); }, latest + 200, "all-clear after bring-up");
  b.check(b.now() - b.restart_at() >= (uint64_t)earliest, "model all-clear too early");

  // One alarm crossing, true if it got a retrain. The alarm falls inside
  // the retrain, as the windows age out with no traffic.
  auto cross = [&]() -> bool {
    const bool stop = b.ref_count() >= limit;
    const int esc = b.escalations();
    const int done = b.retrains_done();
    b.forget_clear_in_run();
    b.alarm(true);
    if (stop) {
      b.run(2 * b.cfg().quiet() + 20);
      b.check(b.escalations() == esc + 1, "escalation not stopped at the reference count");
      b.check(b.retrain_state() == 3, "retrain state not escalation stopped");
      b.check(b.retrains_done() == done && !b.req(), "retrain after escalation stopped");
      return false;
    }
    b.run_until([&] { return b.req() && b.type() == TYPE_RETRAIN && b.ack(); }, 400,
                "retrain grant");
    b.run(2);
    b.alarm(false);
    b.run_until([&] { return b.retrains_done() > done; }, 4 * job, "retrain end");
    b.check(b.escalations() == esc, "escalation stopped below the reference count");
    b.check(b.clear_in_run(), "all-clear never high inside the retrain");
    return true;
  };

  // The lane fails again soon after the first burst report, well inside
  // the quiet period
  auto fail_again = [&]() {
    b.run_until([&] { return b.heard(); }, 400, "burst report after the retrain");
    b.run(8);
    b.check(!b.model_all_clear(), "all-clear before the lane fails again");
  };

  // Clean lane, up to a clock before the spec allows the all-clear, or to
  // the clock after which it must have risen
  auto stay_clean = [&](bool past_period) {
    b.run_until([&] { return b.heard(); }, 400, "burst report after the retrain");
    const uint64_t until = b.report_at() + (past_period ? latest + 4 : earliest - 4);
    while (b.now() < until) b.step();
    b.check(b.model_all_clear() == past_period, "model all-clear against the quiet period");
    b.run(3);
  };

  auto recover = [&]() {
    b.alarm(false);
    b.run_until([&] { return b.model_all_clear(); }, latest + 50, "all-clear after recovery");
    b.run(3);
    b.check(b.retrain_state() == 0, "escalation not restarted by the all-clear");
    b.check(b.ref_count() == 0, "reference count not cleared");
  };

  // Fails after every retrain: RETRAIN_LIMIT retrains, then escalation
  int crossings = 0;
  bool retrained = true;
  while (retrained && crossings <= limit + 1) {
    retrained = cross();
    crossings++;
    if (retrained) fail_again();
  }
  b.check(crossings == limit + 1, "escalation not at crossing RETRAIN_LIMIT + 1");
  b.check(b.retrains_done() == limit, "retrains before escalation differ from RETRAIN_LIMIT");
  recover();

  // Clean until just short of the quiet period: the count is kept
  for (int n = 1; n < limit; n++) {
    b.check(cross(), "no retrain below the limit");
    if (n < limit - 1) fail_again();
  }
  stay_clean(false);
  b.check(cross(), "no retrain at RETRAIN_LIMIT - 1");
  fail_again();
  b.check(!cross(), "count cleared before the quiet period ended");
  recover();

  // Clean past the quiet period: the count clears and the limit starts over
  for (int n = 1; n < limit; n++) {
    b.check(cross(), "no retrain below the limit");
    if (n < limit - 1) fail_again();
  }
  stay_clean(true);
  crossings = 0;
  retrained = true;
  while (retrained && crossings <= limit + 1) {
    retrained = cross();
    crossings++;
    if (retrained) fail_again();
  }
  b.check(crossings == limit + 1, "count not cleared after the quiet period");
  b.check(b.escalations() == 3, "escalations differ from the three expected");
  std::printf("escalation_long_retrain: %d retrains of %d clocks, window %d clocks, %d escalations\n",
              b.retrains_done(), job, QUIET_DONE * bucket, b.escalations());
}

// Store priorities, training load, probes and the eye-scan type
static void test_store(Bench& b) {
  b.answer(Bench::Answer::Prompt, 1);

  // Swap with an override of the same lane in the same clock
  nudge(b, 2);
  b.update_req();
  b.run_until([&] { return b.req() && b.ack() && b.busy_now() == 0; }, 200, "granted window");
  const Lane s2 = b.shadow()[2];
  b.override_rx(2, s2.rxph + 7, s2.thu + 1, s2.thl - 1);
  b.run_until([&] { return b.swaps() == 1; }, 50, "swap");
  wait_idle(b, 100);

  // Rollback with an override and with a tracker step in the same clock
  b.ref();
  b.run(2);
  b.run_until([&] { return b.busy_now() == 0; }, 100, "idle lanes in the gap");
  b.rollback(1u << 2);
  b.override_rx(2, 2000, 60, 30);
  b.step();
  b.rollback(1u << 4);
  b.tracker_step(4, 2222);
  b.step();
  b.tracker_step(6, 2345);
  b.override_rx(6, 2100, 61, 31);
  b.step();
  b.override_tx(1, 700);
  b.step();
  b.run(b.cfg().trfc);

  // Tracker probe drives the AFE, live elsewhere
  b.ref();
  b.run(2);
  b.run_until([&] { return b.busy_now() == 0; }, 100, "idle lanes in the gap");
  b.probe(9, 3000, true);
  b.run(3);
  b.check(b.afe(9).rxph == 3000, "probe not on the AFE output");
  b.check(b.afe(8) == b.live()[8], "lane without probe not at live");
  b.probe(9, 3000, false);
  b.run(3);
  b.check(b.afe(9) == b.live()[9], "probe not restored to live");
  b.run(b.cfg().trfc);

  // Training load of some lanes
  Settings t = trained(b);
  b.train_load(t, 0x2A5A5u);
  b.run(3);

  // Eye scan request and run
  b.eye_start();
  b.run_until([&] { return b.req() && b.type() == TYPE_SCAN; }, 200, "eye-scan request");
  const int done = b.retrains_done();
  b.run_until([&] { return b.retrains_done() > done; }, 400, "eye scan end");
}

// Tracking enabled with every shadow equal to live: nothing to swap, so no
// request is raised
static void test_no_change(Bench& b) {
  b.traffic(0.5);
  b.answer(Bench::Answer::Prompt, 2);
  b.check(b.cfg().trk_en, "tracking must be enabled for this test");
  for (int n = 0; n < 3000; n++) {
    b.run(1);
    b.check(!b.req(), "request with no shadow change");
  }
  b.check(b.windows() == 0, "window with no shadow change");
}

// Random mix of every stimulus
static void test_soak(Bench& b) {
  b.cfg().retrain_limit = 3;
  b.apply();
  b.traffic(0.5);
  b.refresh_rate(0.004);
  b.job_length(60);
  for (int n = 0; n < 30000; n++) {
    if (b.chance(0.01)) {
      const int pick = b.rand_int(0, 4);
      b.answer(pick == 0 ? Bench::Answer::Never
                         : pick == 1 ? Bench::Answer::After : Bench::Answer::Prompt,
               b.rand_int(1, b.cfg().quiet()), b.rand_int(0, b.cfg().resp_timeout + 2));
    }
    if (b.chance(0.01)) {
      const int l = b.rand_int(0, RXL - 1);
      const Lane& s = b.live()[l];
      b.override_rx(l, s.rxph + b.rand_int(-3, 3), s.thu, s.thl);
    }
    if (b.chance(0.003)) b.update_req();
    if (b.chance(0.0005)) b.alarm(true);
    if (b.chance(0.01)) b.alarm(false);
    if (b.chance(0.0005)) b.all_clear(true);
    if (b.chance(0.0003)) b.eye_start();
    b.step();
    b.all_clear(false);
  }
  std::printf("soak: %d swaps, %d timeouts, %d deadlines, %d retrains or scans, %d strays\n",
              b.swaps(), b.timeouts(), b.deadlines(), b.retrains_done(), b.strays());
  b.check(b.swaps() > 10, "too few swaps in the soak");
}

// Controller breaking the acknowledge rules: early drop and a long tail
static void test_broken_ack(Bench& b) {
  b.traffic(0.5);
  b.answer(Bench::Answer::Prompt, 1);
  b.drop_early(2);
  const Settings before = b.live();
  nudge(b, 7);
  b.update_req();
  b.run_until([&] { return b.deadlines() == 1; }, 400, "window ended by an early drop");
  b.check(b.swaps() == 0, "swap after the acknowledge fell");
  b.check(b.live() == before, "live changed by a window without a swap");
  b.drop_early(0);
  b.run_until([&] { return b.swaps() == 1; }, 600, "swap after the early drop");
  wait_idle(b, 100);
  b.ref();
  b.run(b.cfg().trfc + 2);

  b.stick(b.cfg().quiet() + 3);
  nudge(b, 8);
  b.update_req();
  b.run_until([&] { return b.swaps() == 2; }, 600, "swap with a long tail");
  wait_idle(b, 100);
  b.check(b.strays() > 0, "tail longer than ACK_LATENCY not flagged");
  b.stick(0);
  b.run(20);
}

// Reset in the middle of a window, request in the first clock after it
static void test_reset_mid(Bench& b) {
  b.traffic(0.4);
  b.answer(Bench::Answer::Prompt, 2);
  for (int n = 0; n < 5; n++) {
    nudge(b, n);
    b.update_req();
    b.run_until([&] { return b.req(); }, 200, "request");
    b.run(b.rand_int(0, 6));
    b.reset(2);
    b.bring_up(trained(b), 20 + n);
    const int s0 = b.swaps();
    nudge(b, n);
    b.update_req();
    b.run_until([&] { return b.swaps() > s0; }, 400, "swap after reset");
    wait_idle(b, 100);
    b.ref();
    b.run(b.cfg().trfc + 2);
  }
}

// ============================================================================
// Main
// ============================================================================
int main(int argc, char** argv) {
  std::string test = "window";
  uint64_t seed = 1;
  for (int a = 1; a < argc; a++) {
    if (!std::strncmp(argv[a], "+test=", 6)) test = argv[a] + 6;
    if (!std::strncmp(argv[a], "+seed=", 6)) seed = std::strtoull(argv[a] + 6, nullptr, 10);
  }

  static const std::map<std::string, std::function<void(Bench&)>> tests = {
      {"window", test_window},
      {"timeout", test_timeout},
      {"late_ack_retrain", test_late_ack_retrain},
      {"tail_then_request", test_tail_then_request},
      {"release_tail", test_release_tail},
      {"verify_first", test_verify_first},
      {"swap_with_command", test_swap_with_command},
      {"hold_settle", test_hold_settle},
      {"retrain_bound", test_retrain_bound},
      {"escalation", test_escalation},
      {"escalation_long_retrain", test_escalation_long_retrain},
      {"store", test_store},
      {"soak", test_soak},
      {"no_change", test_no_change},
      {"broken_ack", test_broken_ack},
      {"reset_mid", test_reset_mid},
      {"zero_fields", test_zero_fields},
  };
  auto entry = tests.find(test);
  if (entry == tests.end()) {
    std::printf("FAIL %s: no such test\n", test.c_str());
    return 2;
  }

  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->randSeed((int)seed);
  context->fatalOnError(false);

  Bench bench(context.get(), seed);
  bool stopped = false;
  try {
    bench.reset(3);
    bench.bring_up(trained(bench), 13);
    entry->second(bench);
    bench.run(20);
  } catch (const std::exception&) {
    stopped = true;
  }

  const bool pass = !stopped && bench.errors() == 0;
  std::printf("%s %s seed %llu: %llu clocks, %d swaps, %d timeouts, %d deadlines, %d errors\n",
              pass ? "PASS" : "FAIL", test.c_str(), (unsigned long long)seed,
              (unsigned long long)bench.now(), bench.swaps(), bench.timeouts(), bench.deadlines(),
              bench.errors());
  return pass ? 0 : 1;
}

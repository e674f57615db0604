// ============================================================================
// tb_aln.cpp : alignment unit testbench and reference model
// ============================================================================

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vpk_aln.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

// ----------------------------------------------------------------------------
// Slice constants, from the interface specification
// ----------------------------------------------------------------------------
static const int RXL      = 18;
static const int DQL      = 16;
static const int NS       = 40;
static const int POS_MAX  = 80;
static const int DLY_MAX  = 15;
static const int SYM_ZERO = 1;

static const int OP_NOP  = 0;
static const int OP_RD   = 1;
static const int OP_WR   = 2;
static const int OP_REF  = 3;
static const int OP_MRW  = 4;
static const int OP_RDTR = 5;
static const int OP_WRTR = 6;

static const int TAG_NONE  = 0;
static const int TAG_DATA  = 1;
static const int TAG_TRAIN = 2;
static const int TAG_WCRC  = 3;

// Write data leaves the DFI input tWRLAT = CMD_DELAY + WL - 6 clocks after
// the WR, reaches the pattern mux three clocks later and afe_tx_sym two
// clocks after that.
static const int WR_TO_MUX = -3;
static const int MUX_TO_AFE = 2;

// ----------------------------------------------------------------------------
// Wide port access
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

// ----------------------------------------------------------------------------
// Configuration
// ----------------------------------------------------------------------------
struct Config {
  int cmd_delay = 4;
  int rl        = 8;
  int wl        = 2;
  int wcrcl     = 4;
  int gate      = 13;
};

struct Frame {
  int  rd_tag = TAG_NONE;
  bool wcrc   = false;
};

struct TxWord {
  std::array<std::array<int, NS>, DQL> sym;
  bool carries = false;
  TxWord() {
    for (auto& lane : sym) lane.fill(SYM_ZERO);
  }
};

// A burst of one symbol word per lane
using Burst = std::array<std::array<int, NS>, RXL>;

// ============================================================================
// Bench
// ============================================================================
class Bench {
 public:
  Bench(VerilatedContext* context, uint64_t seed)
      : ctx_(context), dut_(new Vpk_aln(context)), rng_(seed) {
    for (int l = 0; l < RXL; l++) pos_[l] = 40;
    for (int l = 0; l < DQL; l++) dly_[l] = 0;
    apply_static();

    // Start out of reset, so that the reset below is an edge
    dut_->clk = 0;
    dut_->rst_n = 1;
    dut_->eval();
  }

  ~Bench() { dut_->final(); }

  // --------------------------------------------------------------------------
  // Stimulus interface
  // --------------------------------------------------------------------------
  int rand_int(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng_); }
  bool chance(double p) { return std::uniform_real_distribution<double>(0, 1)(rng_) < p; }

  uint64_t now() const { return t_; }
  int errors() const { return errors_; }
  const Config& cfg() const { return cfg_; }

  void set_cfg(const Config& cfg) {
    require_idle("configuration change");
    cfg_ = cfg;
  }
  void set_gate(int gate) { cfg_.gate = gate; }
  void set_pos(int lane, int pos) { pos_[lane] = pos; }
  void set_dly(int lane, int dly) { dly_[lane] = dly; }
  void set_skew(int lane, int skew) { skew_[lane] = skew; }
  void allow_bump(bool on) { allow_bump_ = on; }
  void check_bursts(bool on) { check_bursts_ = on; }

  // Queue a command for the issue slot of the current clock
  void issue(int op) {
    if (issue_op_ >= 0) fail("two commands issued in one clock");
    issue_op_ = op;
  }

  // Nothing in flight and every lane idle in the reference for two clocks,
  // so a setting changed now meets no held clock, as with the settings store
  bool idle() const {
    if (!port_q_.empty() || !data_q_.empty()) return false;
    for (const auto& kv : frames_) {
      if (kv.first >= t_) return false;
    }
    for (const auto& kv : tx_exp_) {
      if (kv.first >= t_ && kv.second.carries) return false;
    }
    return loose_at(t_) == 0 && (t_ < 1 || loose_at(t_ - 1) == 0) &&
           (t_ < 2 || loose_at(t_ - 2) == 0);
  }

  void run_until_idle(int limit = 400) {
    for (int i = 0; i < limit && !idle(); i++) step();
    if (!idle()) fail("bench did not drain");
  }

  void run(int clocks) {
    for (int i = 0; i < clocks; i++) step();
  }

  void reset(int clocks) {
    in_reset_ = true;
    port_q_.clear();
    data_q_.clear();
    frames_.clear();
    bursts_.clear();
    tx_exp_.clear();
    strict_.clear();
    loose_.clear();
    pin_.clear();
    last_rd_frame_ = 0;
    last_wcrc_frame_ = 0;
    for (int i = 0; i < clocks; i++) step();
    in_reset_ = false;
    release_ = t_;
  }

  void fail(const std::string& what) {
    errors_++;
    if (errors_ <= 20) std::printf("ERROR clock %llu: %s\n", (unsigned long long)t_, what.c_str());
  }

  int collisions() const { return collisions_; }
  int bumps() const { return bumps_; }
  int frames_seen() const { return frames_seen_; }
  int bursts_checked() const { return bursts_checked_; }
  int bursts_whole() const { return bursts_whole_; }
  uint64_t pin_clocks() const { return pin_clocks_; }
  uint32_t pin_busy() const { return pin_now_; }

  // --------------------------------------------------------------------------
  // One clock
  // --------------------------------------------------------------------------
  void step() {
    drive();
    dut_->clk = 0;
    dut_->eval();
    check();
    dut_->clk = 1;
    dut_->eval();
    if (ctx_->gotFinish() || ctx_->gotError()) {
      fail("simulation stopped by an assertion");
      throw std::runtime_error("assertion");
    }
    issue_op_ = -1;
    t_++;
  }

 private:
  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------
  void require_idle(const char* what) {
    if (!idle()) fail(std::string(what) + " with traffic in flight");
  }

  int sample(int lane, int64_t n) {
    if (n < 0) return 0;
    auto& v = samples_[lane];
    while ((int64_t)v.size() <= n) v.push_back(rand_int(0, 3));
    return v[n];
  }

  void set_sample(int lane, int64_t n, int value) {
    sample(lane, n);
    samples_[lane][n] = value;
  }

  void mark(std::map<uint64_t, uint32_t>& map, uint64_t from, uint64_t to, uint32_t lanes) {
    for (uint64_t c = from; c <= to; c++) map[c] |= lanes;
  }

  uint32_t strict_at(uint64_t c) const {
    auto it = strict_.find(c);
    return it == strict_.end() ? 0 : it->second;
  }

  uint32_t loose_at(uint64_t c) const {
    auto it = loose_.find(c);
    return it == loose_.end() ? 0 : it->second;
  }

  void mark_busy(uint64_t from, uint64_t to, uint32_t lanes, int late) {
    mark(strict_, from, to, lanes);
    mark(loose_, from, to + late, lanes);
  }

  // Pin busy ends two clocks before the last held clock of the interface
  // specification, section 8
  void mark_pin(int64_t from, int64_t held, uint32_t lanes) {
    if (held - 2 >= from) mark(pin_, (uint64_t)from, (uint64_t)(held - 2), lanes);
  }

  uint32_t pin_at(uint64_t c) const {
    auto it = pin_.find(c);
    return it == pin_.end() ? 0 : it->second;
  }

  // --------------------------------------------------------------------------
  // Drive the inputs of clock t
  // --------------------------------------------------------------------------
  void apply_static() {
    dut_->cfg_cmd_delay = cfg_.cmd_delay;
    dut_->cfg_rl        = cfg_.rl;
    dut_->cfg_wl        = cfg_.wl;
    dut_->cfg_wcrcl     = cfg_.wcrcl;
    dut_->upd_gate      = cfg_.gate;
    for (int l = 0; l < RXL; l++) put_bits(dut_->upd_rx_pos, 7 * l, 7, pos_[l]);
    uint64_t dly = 0;
    for (int l = 0; l < DQL; l++) dly |= (uint64_t)dly_[l] << (4 * l);
    dut_->upd_tx_dly = dly;
  }

  void drive() {
    dut_->rst_n = in_reset_ ? 0 : 1;
    apply_static();
    pos_hist_[t_] = pos_;
    gate_hist_[t_] = cfg_;

    // Command path head
    dut_->seq_iss_valid = 0;
    dut_->seq_iss_op    = OP_NOP;
    if (issue_op_ >= 0 && !in_reset_) {
      dut_->seq_iss_valid = 1;
      dut_->seq_iss_op    = issue_op_;
      on_issue(issue_op_);
    }

    // DRAM port, CMD_DELAY clocks after the issue
    dut_->dram_cmd_valid = 0;
    dut_->dram_cmd_op    = OP_NOP;
    auto port = port_q_.find(t_);
    if (port != port_q_.end()) {
      dut_->dram_cmd_valid = 1;
      dut_->dram_cmd_op    = port->second;
      on_port(port->second);
      port_q_.erase(port);
    }

    // Write data at the pattern mux
    dut_->cod_tx_valid = 0;
    dut_->pat_tx_valid = 0;
    auto data = data_q_.find(t_);
    if (data != data_q_.end()) {
      on_tx_burst(data->second);
      data_q_.erase(data);
    }

    // Samples of pin interval t - 1
    for (int l = 0; l < RXL; l++) {
      for (int k = 0; k < NS; k++) {
        put_bits(dut_->afe_rx_sym, 80 * l + 2 * k, 2, sample(l, 40 * ((int64_t)t_ - 1) + k));
      }
    }
  }

  // --------------------------------------------------------------------------
  // Reference: commands
  // --------------------------------------------------------------------------
  void on_issue(int op) {
    const uint64_t i = t_;
    const uint64_t c = i + cfg_.cmd_delay;
    const uint32_t all = (1u << RXL) - 1;
    const uint32_t dq  = (1u << DQL) - 1;
    const uint32_t edc = all & ~dq;

    port_q_[c] = op;

    // Busy is registered, so it rises in the clock after the issue clock.
    // A read holds its lanes up to the clock after its pin interval at
    // least, even where the gate frames it sooner.
    if (op == OP_RD || op == OP_RDTR) {
      const uint64_t pins = c + cfg_.rl + 1;
      const uint64_t frame = c + std::max(cfg_.gate, 1);
      if (pins > frame) pin_clocks_ += pins - frame;
      mark_busy(i + 1, pins, all, 0);
      mark_pin(i + 1, pins, all);
    }
    if (op == OP_WR || op == OP_WRTR) {
      // The burst is on afe_tx_sym at c + WL - 1, its spill one clock later
      // when any lane has a delay, and the serializer needs one clock more.
      const int64_t z = (int64_t)c + cfg_.wl + WR_TO_MUX;
      bool spill = false;
      for (int l = 0; l < DQL; l++) spill = spill || dly_[l] != 0;
      const uint64_t last = z + MUX_TO_AFE + (spill ? 1 : 0);
      mark_busy(i + 1, last + 1, dq, 0);
      mark_pin(i + 1, last + 3, dq);

      TxRequest request;
      request.from_pattern = (op == OP_WRTR);
      for (int l = 0; l < DQL; l++) {
        for (int k = 0; k < NS; k++) request.sym[l][k] = rand_int(0, 3);
      }
      if (z < (int64_t)t_) fail("write latency below zero in the bench");
      data_q_[z] = request;
    }
    // A WR keeps the EDC lanes up to the clock after the pin interval of its
    // returned CRC, whatever the gate
    if (op == OP_WR) {
      mark_busy(i + 1, c + cfg_.wl + cfg_.wcrcl + 1, edc, 0);
      mark_pin(i + 1, c + cfg_.wl + cfg_.wcrcl + 1, edc);
    }
  }

  void on_port(int op) {
    const uint64_t c = t_;
    const uint32_t all = (1u << RXL) - 1;
    const uint32_t edc = all & ~((1u << DQL) - 1);

    // Latencies as they stood in the clock before the port clock
    const Config& lat = gate_hist_.count(c - 1) ? gate_hist_[c - 1] : cfg_;

    if (op == OP_RD || op == OP_RDTR) {
      uint64_t f = c + std::max(lat.gate, 1);
      if (f <= last_rd_frame_) {
        if (!allow_bump_) fail("bench scheduled two reads into one frame");
        f = last_rd_frame_ + 1;
        bumps_++;
      }
      last_rd_frame_ = f;
      if (frames_[f].rd_tag != TAG_NONE) fail("bench placed two reads in one slot");
      frames_[f].rd_tag = (op == OP_RD) ? TAG_DATA : TAG_TRAIN;
      if (frames_[f].wcrc) collisions_++;
      mark_busy(c + 1, f, all, 0);
      mark_pin(c + 1, f - 5, all);

      // The DRAM drives symbol j at 40(c + RL) + j and a lane with skew s
      // samples it as sample 40(c + RL) + s + j.
      Burst burst;
      for (int l = 0; l < RXL; l++) {
        for (int j = 0; j < NS; j++) {
          burst[l][j] = rand_int(0, 3);
          set_sample(l, 40 * ((int64_t)c + lat.rl) + skew_[l] + j, burst[l][j]);
        }
      }
      bursts_[f] = burst;
    }
    if (op == OP_WR) {
      int depth = lat.wl + lat.wcrcl - lat.rl + lat.gate;
      uint64_t f = c + std::max(depth, 1);
      if (f <= last_wcrc_frame_) {
        if (!allow_bump_) fail("bench scheduled two write CRCs into one frame");
        f = last_wcrc_frame_ + 1;
        bumps_++;
      }
      last_wcrc_frame_ = f;
      frames_[f].wcrc = true;
      if (frames_[f].rd_tag != TAG_NONE) collisions_++;
      mark_busy(c + 1, f, edc, 0);
      mark_pin(c + 1, f - 5, edc);
    }
  }

  // --------------------------------------------------------------------------
  // Reference: TX bursts
  // --------------------------------------------------------------------------
  struct TxRequest {
    bool from_pattern = false;
    std::array<std::array<int, NS>, DQL> sym;
  };

  void on_tx_burst(const TxRequest& request) {
    const uint64_t z = t_;
    auto& sym = request.from_pattern ? dut_->pat_tx_sym : dut_->cod_tx_sym;
    if (request.from_pattern) {
      dut_->pat_tx_valid = 1;
    } else {
      dut_->cod_tx_valid = 1;
    }
    for (int l = 0; l < DQL; l++) {
      for (int j = 0; j < NS; j++) {
        put_bits(sym, 80 * l + 2 * j, 2, request.sym[l][j]);

        // Symbol j goes to index j + d, past 39 into the next word
        const int at = j + dly_[l];
        TxWord& word = tx_exp_[z + MUX_TO_AFE + at / NS];
        word.sym[l][at % NS] = request.sym[l][j];
        word.carries = true;
      }
    }
  }

  // --------------------------------------------------------------------------
  // Check the outputs of clock t
  // --------------------------------------------------------------------------
  void check() {
    char text[200];

    if (in_reset_) {
      if (dut_->aln_rx_valid || dut_->aln_tag_err || dut_->afe_tx_en || dut_->aln_busy ||
          dut_->aln_pin_busy) {
        fail("outputs active in reset");
      }
      return;
    }

    // Input register
    if (t_ >= release_ + 1 && t_ >= 2) {
      for (int l = 0; l < RXL; l++) {
        for (int k = 0; k < NS; k++) {
          const int want = sample(l, 40 * ((int64_t)t_ - 2) + k);
          const int got  = get_bits(dut_->aln_raw_sym, 80 * l + 2 * k, 2);
          if (want != got) {
            std::snprintf(text, sizeof text, "raw lane %d sym %d: want %d got %d", l, k, want, got);
            fail(text);
          }
        }
      }
    }

    // Framed symbols: sample 40(f - 6) + position + j, with the position
    // driven two clocks before the newest word was on afe_rx_sym
    if (t_ >= release_ + 5 && t_ >= 7) {
      const auto& pos = pos_hist_[t_ - 5];
      for (int l = 0; l < RXL; l++) {
        for (int j = 0; j < NS; j++) {
          const int want = sample(l, 40 * ((int64_t)t_ - 6) + pos[l] + j);
          const int got  = get_bits(dut_->aln_rx_sym, 80 * l + 2 * j, 2);
          if (want != got) {
            std::snprintf(text, sizeof text, "framed lane %d pos %d sym %d: want %d got %d", l,
                          pos[l], j, want, got);
            fail(text);
          }
        }
      }
    }

    // Frame valid, tag and collision flag
    Frame want;
    auto frame = frames_.find(t_);
    if (frame != frames_.end()) want = frame->second;
    const bool want_valid = want.rd_tag != TAG_NONE || want.wcrc;
    const int  want_tag   = want.rd_tag != TAG_NONE ? want.rd_tag : (want.wcrc ? TAG_WCRC : 0);
    const bool want_err   = want.rd_tag != TAG_NONE && want.wcrc;
    if (dut_->aln_rx_valid != want_valid || dut_->aln_rx_tag != want_tag ||
        dut_->aln_tag_err != want_err) {
      std::snprintf(text, sizeof text, "frame: want valid %d tag %d err %d, got %d %d %d",
                    want_valid, want_tag, want_err, dut_->aln_rx_valid, dut_->aln_rx_tag,
                    dut_->aln_tag_err);
      fail(text);
    }
    if (dut_->aln_rx_valid) frames_seen_++;

    // Burst content framed at the trained positions
    auto burst = bursts_.find(t_);
    if (burst != bursts_.end()) {
      bool same = true;
      for (int l = 0; l < RXL; l++) {
        for (int j = 0; j < NS; j++) {
          same = same && get_bits(dut_->aln_rx_sym, 80 * l + 2 * j, 2) == burst->second[l][j];
        }
      }
      (same ? bursts_whole_ : bursts_missed_)++;
      if (check_bursts_) {
        for (int l = 0; l < RXL; l++) {
          for (int j = 0; j < NS; j++) {
            const int got = get_bits(dut_->aln_rx_sym, 80 * l + 2 * j, 2);
            if (got != burst->second[l][j]) {
              std::snprintf(text, sizeof text, "burst lane %d skew %d sym %d: want %d got %d", l,
                            skew_[l], j, burst->second[l][j], got);
              fail(text);
            }
          }
        }
        bursts_checked_++;
      }
      bursts_.erase(burst);
    }

    // TX word and drive enable
    TxWord idle_word;
    auto tx = tx_exp_.find(t_);
    const TxWord& tx_want = (tx != tx_exp_.end()) ? tx->second : idle_word;
    if (dut_->afe_tx_en != tx_want.carries) {
      std::snprintf(text, sizeof text, "afe_tx_en: want %d got %d", tx_want.carries,
                    dut_->afe_tx_en);
      fail(text);
    }
    for (int l = 0; l < DQL; l++) {
      for (int k = 0; k < NS; k++) {
        const int got = get_bits(dut_->afe_tx_sym, 80 * l + 2 * k, 2);
        if (got != tx_want.sym[l][k]) {
          std::snprintf(text, sizeof text, "afe_tx_sym lane %d sym %d delay %d: want %d got %d",
                        l, k, dly_[l], tx_want.sym[l][k], got);
          fail(text);
        }
      }
    }

    // Busy: never clear inside a reference interval, and never set outside
    // one or its allowed lateness
    const uint32_t busy = dut_->aln_busy;
    const uint32_t must = strict_at(t_);
    const uint32_t may  = loose_at(t_);
    if ((must & ~busy) != 0) {
      std::snprintf(text, sizeof text, "busy clear early: lanes %05x want %05x got %05x",
                    must & ~busy, must, busy);
      fail(text);
    }
    if ((busy & ~may) != 0) {
      std::snprintf(text, sizeof text, "busy set without cause: lanes %05x allowed %05x",
                    busy & ~may, may);
      fail(text);
    }

    // Pin busy, exactly
    const uint32_t pin = dut_->aln_pin_busy;
    if (pin != pin_at(t_)) {
      std::snprintf(text, sizeof text, "pin busy: want %05x got %05x", pin_at(t_), pin);
      fail(text);
    }
    pin_now_ = pin;

    // Drop history no longer needed
    if (t_ > 16) {
      pos_hist_.erase(t_ - 16);
      gate_hist_.erase(t_ - 16);
      frames_.erase(t_ - 1);
      tx_exp_.erase(t_ - 1);
      strict_.erase(t_ - 2);
      loose_.erase(t_ - 2);
      pin_.erase(t_ - 2);
    }
  }

  VerilatedContext* ctx_;
  std::unique_ptr<Vpk_aln> dut_;
  std::mt19937_64 rng_;

  uint64_t t_ = 0;
  uint64_t release_ = 0;
  bool in_reset_ = false;
  int errors_ = 0;
  int issue_op_ = -1;
  bool allow_bump_ = false;
  bool check_bursts_ = false;

  Config cfg_;
  std::array<int, RXL> pos_{};
  std::array<int, DQL> dly_{};
  std::array<int, RXL> skew_{};

  std::array<std::vector<uint8_t>, RXL> samples_;
  std::map<uint64_t, std::array<int, RXL>> pos_hist_;
  std::map<uint64_t, Config> gate_hist_;

  std::map<uint64_t, int> port_q_;
  std::map<uint64_t, TxRequest> data_q_;
  std::map<uint64_t, Frame> frames_;
  std::map<uint64_t, Burst> bursts_;
  std::map<uint64_t, TxWord> tx_exp_;
  std::map<uint64_t, uint32_t> strict_;
  std::map<uint64_t, uint32_t> loose_;
  std::map<uint64_t, uint32_t> pin_;
  uint32_t pin_now_ = 0;
  uint64_t last_rd_frame_ = 0;
  uint64_t last_wcrc_frame_ = 0;

  int collisions_ = 0;
  int bumps_ = 0;
  int frames_seen_ = 0;
  int bursts_checked_ = 0;
  int bursts_whole_ = 0;
  int bursts_missed_ = 0;
  uint64_t pin_clocks_ = 0;
};

// ============================================================================
// Stimulus helpers
// ============================================================================

// A legal random configuration: tWRLAT not negative, every frame at least
// one clock after its port command
static Config random_config(Bench& b, bool typical_gate) {
  Config cfg;
  cfg.rl = b.rand_int(4, 16);
  cfg.wl = b.rand_int(1, 8);
  cfg.wcrcl = b.rand_int(1, 8);
  cfg.cmd_delay = b.rand_int(std::max(1, 6 - cfg.wl), 8);
  if (typical_gate) {
    cfg.gate = cfg.rl + b.rand_int(4, 6);
  } else {
    const int low = std::max(1, cfg.rl - cfg.wl - cfg.wcrcl + 1);
    cfg.gate = b.rand_int(low, 63);
  }
  return cfg;
}

// Random traffic of every command kind, with back-to-back runs
static void random_traffic(Bench& b, int clocks, double load) {
  static const int ops[] = {OP_RD, OP_RDTR, OP_WR, OP_WRTR, OP_MRW, OP_REF, OP_NOP};
  int run_op = -1;
  int run_left = 0;
  for (int i = 0; i < clocks; i++) {
    if (run_left > 0) {
      b.issue(run_op);
      run_left--;
    } else if (b.chance(load)) {
      const int op = ops[b.rand_int(0, 6)];
      if (b.chance(0.3)) {
        run_op = op;
        run_left = b.rand_int(1, 6);
      }
      b.issue(op);
    }
    b.step();
  }
}

// ============================================================================
// Tests
// ============================================================================

// Every position 0 to 80 on every lane, then a new position every clock
static void test_pos_sweep(Bench& b) {
  b.run_until_idle();
  for (int p = 0; p <= POS_MAX; p++) {
    for (int l = 0; l < RXL; l++) b.set_pos(l, (p + 9 * l) % (POS_MAX + 1));
    b.run(4);
  }
  for (int i = 0; i < 600; i++) {
    for (int l = 0; l < RXL; l++) b.set_pos(l, b.rand_int(0, POS_MAX));
    b.step();
  }
}

// Lanes with their own skew, framed at 40(RL - GATE + 6) + skew
static void run_skewed_bursts(Bench& b, int base, int offset, const std::vector<int>& skews,
                              int bursts) {
  b.run_until_idle();
  Config cfg = b.cfg();
  cfg.rl = b.rand_int(4, 16);
  cfg.gate = cfg.rl + 6 - base;
  b.set_cfg(cfg);
  for (int l = 0; l < RXL; l++) {
    const int skew = offset + skews[l];
    b.set_skew(l, skew);
    b.set_pos(l, 40 * base + skew);
  }
  b.run(2);
  for (int n = 0; n < bursts;) {
    if (b.chance(0.6)) {
      b.issue(b.chance(0.5) ? OP_RD : OP_RDTR);
      n++;
    }
    b.step();
  }
  b.run_until_idle();
}

static void test_pos_skew(Bench& b) {
  b.check_bursts(true);
  for (int round = 0; round < 12; round++) {
    std::vector<int> skews(RXL);
    for (auto& s : skews) s = b.rand_int(-4, 4);
    const int base = b.rand_int(0, 2);
    const int low = std::max(-40, 4 - 40 * base);
    const int high = std::min(40, POS_MAX - 4 - 40 * base);
    run_skewed_bursts(b, base, b.rand_int(low, high), skews, 40);
  }
  if (b.bursts_checked() < 12 * 40) b.fail("too few bursts checked");
}

// Skew of plus and minus 4 UI around a common offset near a word boundary
static void test_pos_range(Bench& b) {
  b.check_bursts(true);
  const int offsets[] = {-40, -36, -4, 0, 4, 36, 40};
  int combos = 0;
  for (int base = 0; base <= 2; base++) {
    for (int offset : offsets) {
      if (40 * base + offset - 4 < 0 || 40 * base + offset + 4 > POS_MAX) continue;
      std::vector<int> skews(RXL);
      for (int l = 0; l < RXL; l++) skews[l] = (l % 2 == 0) ? 4 : -4;
      skews[2] = 0;
      skews[5] = 3;
      skews[9] = -3;
      run_skewed_bursts(b, base, offset, skews, 24);
      combos++;
    }
  }
  if (combos < 10) b.fail("too few offset combinations");
  if (b.bursts_checked() < combos * 24) b.fail("too few bursts checked");
}

// Reads, training reads and write CRC returns under several settings
static void test_gate_mix(Bench& b) {
  for (int round = 0; round < 16; round++) {
    b.run_until_idle();
    b.set_cfg(random_config(b, round % 2 == 0));
    b.run(2);
    random_traffic(b, 400, 0.7);
  }

  // Settings that put a frame less than one clock after its port command
  // are served one clock after it.
  for (int gate : {0, 2}) {
    b.run_until_idle();
    Config cfg;
    cfg.cmd_delay = 5;
    cfg.rl = 16;
    cfg.wl = 1;
    cfg.wcrcl = 1;
    cfg.gate = gate;
    b.set_cfg(cfg);
    b.run(2);
    random_traffic(b, 200, 0.7);
  }
  b.run_until_idle();
  if (b.frames_seen() < 1000) b.fail("too few frames");
}

// A write CRC meeting a read in one frame, in both orders
static void test_tag_collision(Bench& b) {
  const int before = b.collisions();

  // Read issued first: WCRC frame at c + WL + WCRCL - RL + GATE lands on
  // the read issued WL + WCRCL - RL clocks earlier.
  Config first;
  first.cmd_delay = 4;
  first.rl = 8;
  first.wl = 2;
  first.wcrcl = 4;
  first.gate = 13;
  for (int rdtr = 0; rdtr < 2; rdtr++) {
    b.run_until_idle();
    b.set_cfg(first);
    b.issue(rdtr ? OP_RDTR : OP_RD);
    b.run(2);
    b.issue(OP_WR);
    b.step();
    b.run_until_idle();
  }

  // Write issued first: the read lands on the write CRC slot.
  Config second;
  second.cmd_delay = 3;
  second.rl = 4;
  second.wl = 8;
  second.wcrcl = 8;
  second.gate = 10;
  for (int rdtr = 0; rdtr < 2; rdtr++) {
    b.run_until_idle();
    b.set_cfg(second);
    b.issue(OP_WR);
    b.run(12);
    b.issue(rdtr ? OP_RDTR : OP_RD);
    b.step();
    b.run_until_idle();
  }

  // Back-to-back reads with writes woven in
  b.run_until_idle();
  b.set_cfg(first);
  for (int i = 0; i < 40; i++) {
    b.issue(i % 3 == 2 ? OP_WR : OP_RD);
    b.step();
  }
  b.run_until_idle();

  if (b.collisions() - before < 10) b.fail("collisions did not happen");
}

// The gate moved with frames in flight: no frame lost, doubled or reordered
static void test_gate_inflight(Bench& b) {
  b.allow_bump(true);
  for (int round = 0; round < 20; round++) {
    b.run_until_idle();
    Config cfg;
    cfg.cmd_delay = b.rand_int(1, 8);
    cfg.rl = b.rand_int(4, 16);
    cfg.wl = b.rand_int(std::max(1, 6 - cfg.cmd_delay), 8);
    cfg.wcrcl = b.rand_int(1, 8);
    cfg.gate = cfg.rl + b.rand_int(4, 6) + b.rand_int(0, 12);
    b.set_cfg(cfg);
    for (int i = 0; i < 120; i++) {
      if (i % 17 == 5) {
        const int low = std::max(1, cfg.rl - cfg.wl - cfg.wcrcl + 1);
        b.set_gate(b.rand_int(low, 40));
      }
      if (b.chance(0.7)) b.issue(b.chance(0.8) ? (b.chance(0.5) ? OP_RD : OP_RDTR) : OP_WR);
      b.step();
    }
  }
  b.run_until_idle();
  if (b.bumps() < 20) b.fail("the gate never moved under a frame in flight");
}

// TX symbol delays 0 to 15 with back-to-back bursts
static void test_tx_delay(Bench& b) {
  for (int pass = 0; pass < 2 * (DLY_MAX + 1); pass++) {
    b.run_until_idle();
    Config cfg = b.cfg();
    cfg.wl = b.rand_int(1, 8);
    cfg.cmd_delay = b.rand_int(std::max(1, 6 - cfg.wl), 8);
    b.set_cfg(cfg);
    for (int l = 0; l < DQL; l++) {
      const int d = pass % (DLY_MAX + 1);
      b.set_dly(l, pass < DLY_MAX + 1 ? d : (d + 5 * l) % (DLY_MAX + 1));
    }
    b.run(2);
    for (int train = 0; train < 4; train++) {
      const int length = b.rand_int(1, 8);
      for (int n = 0; n < length; n++) {
        b.issue(b.chance(0.5) ? OP_WR : OP_WRTR);
        b.step();
      }
      b.run(b.rand_int(0, 6));
    }
  }
  b.run_until_idle();
}

// Busy bits under random traffic and random settings
static void test_busy(Bench& b) {
  for (int round = 0; round < 24; round++) {
    b.run_until_idle();
    b.set_cfg(random_config(b, b.chance(0.5)));
    for (int l = 0; l < DQL; l++) b.set_dly(l, b.chance(0.3) ? 0 : b.rand_int(0, DLY_MAX));
    b.run(2);
    random_traffic(b, 300, b.chance(0.5) ? 0.9 : 0.3);
  }
  b.run_until_idle();
}

// Reads with the gate at RL or below, as before the gate step, so that the
// pin interval rather than the frame ends the busy span
static void test_busy_pins(Bench& b) {
  for (int round = 0; round < 24; round++) {
    b.run_until_idle();
    Config cfg = random_config(b, false);
    cfg.gate = b.rand_int(0, cfg.rl);
    b.set_cfg(cfg);
    b.run(2);
    for (int i = 0; i < 80; i++) {
      if (b.chance(0.3)) {
        const int pick = b.rand_int(0, 3);
        b.issue(pick == 0 ? OP_WRTR : (pick == 1 ? OP_RDTR : OP_RD));
      }
      b.step();
    }
  }
  b.run_until_idle();
  if (b.pin_clocks() < 1000) b.fail("too few clocks held past the frame by the pin interval");
}

// Last held clock of a burst, from its DRAM port clock, by the interface
// specification, section 8, with no symbol delay
static int held_distance(const Config& cfg, int op) {
  if (op == OP_RD || op == OP_RDTR) return std::max(cfg.rl + 1, cfg.gate - 5);
  if (op == OP_WRTR) return cfg.wl + 2;
  const int crc = cfg.wl + cfg.wcrcl + 1;
  const int frame = cfg.wl + cfg.wcrcl - cfg.rl + cfg.gate - 5;
  return std::max({cfg.wl + 2, crc, frame});
}

// Pin busy spans at the largest latencies, with the gate trained, restored
// above RL + 6 and random
static void test_pin_busy(Bench& b) {
  Config cfg;
  cfg.cmd_delay = 8;
  cfg.rl = 16;
  cfg.wl = 8;
  cfg.wcrcl = 4;
  for (int gate : {21, 20, 22, 28, 40}) {
    b.run_until_idle();
    cfg.gate = gate;
    b.set_cfg(cfg);
    b.run(2);
    for (int op : {OP_RD, OP_RDTR, OP_WR, OP_WRTR}) {
      b.issue(op);
      b.step();
      b.run_until_idle();
      for (int n = 0; n < 6; n++) {
        b.issue(op);
        b.step();
      }
      b.run_until_idle();
    }
    random_traffic(b, 300, 0.6);
  }
  for (int round = 0; round < 16; round++) {
    b.run_until_idle();
    b.set_cfg(random_config(b, b.chance(0.5)));
    b.run(2);
    random_traffic(b, 200, 0.7);
  }
  b.run_until_idle();
}

// Swap clock of a tracking window after one burst issued in the grant clock
// g: the first clock after g with the pin busy bits clear and no command,
// then H clocks of hold. The traffic blocked from the clock before g to the
// fall of the request is CMD_DELAY + D + H + 1 (interface specification,
// section 5.3).
static void test_swap_clock(Bench& b) {
  struct Case {
    int cmd_delay, rl, wl, wcrcl, gate, settle;
    bool within;  // the 32-clock condition holds
  };
  static const Case cases[] = {
      {8, 16, 8, 4, 21, 4, true},   {8, 16, 8, 4, 20, 4, true},  {8, 16, 8, 8, 22, 4, true},
      {4, 8, 2, 4, 13, 4, true},    {8, 16, 8, 4, 28, 4, false}, {4, 16, 1, 8, 20, 15, false},
      {4, 16, 1, 4, 21, 15, false}, {1, 4, 4, 1, 8, 0, true},
  };
  for (const Case& k : cases) {
    Config cfg;
    cfg.cmd_delay = k.cmd_delay;
    cfg.rl = k.rl;
    cfg.wl = k.wl;
    cfg.wcrcl = k.wcrcl;
    cfg.gate = k.gate;
    const int pin_min = k.cmd_delay + std::min(k.rl, k.wl);
    const int hold = std::max(2, k.settle + 1 - pin_min);
    for (int op : {OP_RD, OP_RDTR, OP_WR, OP_WRTR}) {
      b.run_until_idle();
      b.set_cfg(cfg);
      b.run(2);
      const uint64_t g = b.now();
      b.issue(op);
      b.step();
      int waited = 0;
      do {
        b.step();
        waited++;
      } while (b.pin_busy() != 0 && waited < 200);
      const uint64_t s = b.now() - 1;
      const int distance = held_distance(cfg, op);
      const uint64_t want = g + k.cmd_delay + distance - 1;
      const int blocked = (int)(s + hold + 1 - (g - 1));
      std::printf("swap_clock: CMD_DELAY %d RL %d WL %d WCRCL %d GATE %d SETTLE %d op %d: swap "
                  "g+%d, want g+%d, blocked %d\n",
                  k.cmd_delay, k.rl, k.wl, k.wcrcl, k.gate, k.settle, op, (int)(s - g),
                  (int)(want - g), blocked);
      if (s != want) b.fail("swap clock differs from the last held clock less one");
      if (k.within && blocked > 32) b.fail("window blocks more than 32 clocks");
    }
  }
  b.run_until_idle();
}

// Position clock: a read framed in clock f takes the position driven in
// clock f - 5 (interface specification, section 8), so a change in f - 5
// reaches the burst and one in f - 4 does not. Each read starts from a
// wrong position and changes to the one that frames it whole.
static void test_pos_clock(Bench& b) {
  struct Case {
    int cmd_delay, rl, wl, gate;
  };
  static const Case cases[] = {
      {4, 8, 2, 12}, {4, 8, 2, 13}, {4, 8, 2, 14}, {8, 16, 8, 22}, {1, 4, 4, 8}, {8, 16, 8, 20},
  };
  for (const Case& k : cases) {
    Config cfg;
    cfg.cmd_delay = k.cmd_delay;
    cfg.rl = k.rl;
    cfg.wl = k.wl;
    cfg.gate = k.gate;
    const int right = NS * (k.rl - k.gate + 6);
    const int wrong = right >= 8 ? right - 8 : right + 8;
    for (int lead = 8; lead >= 2; lead--) {
      b.run_until_idle();
      b.set_cfg(cfg);
      for (int l = 0; l < RXL; l++) b.set_pos(l, wrong);
      b.run(6);
      const uint64_t frame = b.now() + k.cmd_delay + k.gate;
      b.issue(OP_RD);
      b.step();
      while (b.now() < frame - lead) b.step();
      for (int l = 0; l < RXL; l++) b.set_pos(l, right);
      const int whole = b.bursts_whole();
      b.run_until_idle();
      const bool want = lead >= 5;
      const bool got = b.bursts_whole() != whole;
      std::printf("pos_clock: CMD_DELAY %d RL %d GATE %d, change at f - %d: %s position\n",
                  k.cmd_delay, k.rl, k.gate, lead, got ? "new" : "old");
      if (got != want) b.fail("burst framed with the position of the wrong clock");
    }
  }
  b.run_until_idle();
}

// Reset in mid-traffic, then commands in the first clocks after it
static void test_reset_mid(Bench& b) {
  for (int round = 0; round < 8; round++) {
    b.run_until_idle();
    b.set_cfg(random_config(b, true));
    for (int l = 0; l < DQL; l++) b.set_dly(l, b.rand_int(0, DLY_MAX));
    random_traffic(b, b.rand_int(5, 60), 0.9);
    b.reset(b.rand_int(1, 4));
    b.issue(round % 2 ? OP_RD : OP_WR);
    b.step();
    b.issue(round % 2 ? OP_WR : OP_RDTR);
    b.step();
    random_traffic(b, 80, 0.5);
  }
  b.run_until_idle();
}

// ============================================================================
// Runner
// ============================================================================
int main(int argc, char** argv) {
  std::string test = "gate_mix";
  std::string coverage = "coverage.dat";
  uint64_t seed = 1;
  for (int a = 1; a < argc; a++) {
    if (!std::strncmp(argv[a], "+test=", 6)) test = argv[a] + 6;
    if (!std::strncmp(argv[a], "+seed=", 6)) seed = std::strtoull(argv[a] + 6, nullptr, 10);
    if (!std::strncmp(argv[a], "+coverage=", 10)) coverage = argv[a] + 10;
  }

  static const std::map<std::string, std::function<void(Bench&)>> tests = {
      {"pos_sweep", test_pos_sweep},   {"pos_skew", test_pos_skew},
      {"pos_range", test_pos_range},   {"gate_mix", test_gate_mix},
      {"tag_collision", test_tag_collision}, {"gate_inflight", test_gate_inflight},
      {"tx_delay", test_tx_delay},     {"busy", test_busy},
      {"busy_pins", test_busy_pins},   {"reset_mid", test_reset_mid},
      {"pin_busy", test_pin_busy},     {"swap_clock", test_swap_clock},
      {"pos_clock", test_pos_clock},
  };
  auto entry = tests.find(test);
  if (entry == tests.end()) {
    std::printf("FAIL %s: no such test\n", test.c_str());
    return 2;
  }

  // The gate-in-flight and position-clock tests break the gate and position
  // hold rules on purpose, so the checker's own assertions of those rules
  // are switched off for them.
  std::vector<const char*> args(argv, argv + argc);
  if (test == "gate_inflight") args.push_back("+aln_gate_in_flight");
  if (test == "pos_clock") args.push_back("+aln_pos_in_flight");

  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs((int)args.size(), args.data());
  context->randSeed((int)seed);
  context->fatalOnError(false);

  Bench bench(context.get(), seed);
  bool stopped = false;
  try {
    bench.reset(3);
    entry->second(bench);
    bench.run(8);
  } catch (const std::exception&) {
    stopped = true;
  }

#if VM_COVERAGE
  context->coveragep()->write(coverage.c_str());
#endif

  const bool pass = !stopped && bench.errors() == 0;
  std::printf("%s %s seed %llu: %llu clocks, %d frames, %d bursts checked, %d collisions, "
              "%d bumps, %d errors\n",
              pass ? "PASS" : "FAIL", test.c_str(), (unsigned long long)seed,
              (unsigned long long)bench.now(), bench.frames_seen(), bench.bursts_checked(),
              bench.collisions(), bench.bumps(), bench.errors());
  return pass ? 0 : 1;
}

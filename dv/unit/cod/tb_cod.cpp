// ============================================================================
// tb_cod.cpp : lane codec unit testbench
// ============================================================================

#include <verilated.h>

#include <array>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <functional>
#include <map>
#include <random>
#include <string>

#include "Vpk_cod.h"
#include "cod_ref.h"

namespace {

// ----------------------------------------------------------------------------
// Constants
// ----------------------------------------------------------------------------
constexpr int kTagTrain = 2;
constexpr int kTagData  = 1;
constexpr int kTagWcrc  = 3;

// Specified latencies: dfi_wrdata_en to cod_tx_valid, framed burst to
// dfi_rddata_valid.
constexpr int kTxLatency = 3;
constexpr int kRdLatency = 5;

// Write CRC queue depth of the design, and the longest write-to-WCRC span it
// is sized for (PK_LAT_WR_AFE + 1 + WCRCL 8 + GATE 63 with RL 0).
constexpr int kQueueDepth = 128;
// Clocks of idle EDC lanes after which the codec flushes stale entries
constexpr int kStaleClocks = 4;
constexpr uint32_t kEdcBusy = 0x30000;
constexpr int kLongestReturn = 77;

// Results that have no specified latency must still come within this bound.
constexpr int kMaxLatency = 12;

using Burst = std::array<uint64_t, kDqLanes>;
using CrcPair = std::array<uint32_t, kGroups>;

struct Frame {
  int tag = kTagData;
  bool tag_err = false;
  LaneSyms lanes[kRxLanes];
};

struct CrcResult {
  bool write;
  int fail;
};

struct ReadOut {
  Burst data;
  bool err;
};

struct MainResult {
  uint64_t frame_cycle;
  CrcResult result;
  bool owes_write;
};

// ----------------------------------------------------------------------------
// Wide port access
// ----------------------------------------------------------------------------
uint64_t get_bits(const uint32_t* words, int lsb, int width) {
  uint64_t value = 0;
  for (int bit = 0; bit < width; bit++) {
    int index = lsb + bit;
    value |= static_cast<uint64_t>((words[index / 32] >> (index % 32)) & 1) << bit;
  }
  return value;
}

void set_bits(uint32_t* words, int lsb, int width, uint64_t value) {
  for (int bit = 0; bit < width; bit++) {
    int index = lsb + bit;
    uint32_t mask = 1u << (index % 32);
    if ((value >> bit) & 1) {
      words[index / 32] |= mask;
    } else {
      words[index / 32] &= ~mask;
    }
  }
}

// ----------------------------------------------------------------------------
// Bench
// ----------------------------------------------------------------------------
class Bench {
 public:
  Bench(VerilatedContext* context, const CodeRef& code, uint64_t seed)
      : dut_(new Vpk_cod(context)), code_(code), rng_(seed) {}
  ~Bench() {
    dut_->final();
    delete dut_;
  }

  std::mt19937_64& rng() { return rng_; }
  const CodeRef& code() const { return code_; }
  uint64_t now() const { return cycle_; }
  int errors() const { return errors_; }
  int checks() const { return checks_; }

  // Stimulus
  void write_at(uint64_t cycle, const Burst& data) { writes_[cycle] = data; }
  void frame_at(uint64_t cycle, const Frame& frame) { frames_[cycle] = frame; }
  // A WR on the DRAM port holds the EDC lanes busy until its CRC returns.
  // Tests that send write data without a WR clear this.
  void set_edc_busy(bool busy) { edc_busy_ = busy; }
  bool frame_free(uint64_t cycle) const { return !frames_.count(cycle); }
  Frame frame_copy(uint64_t cycle) const { return frames_.at(cycle); }

  Burst random_burst() {
    Burst data;
    for (auto& lane : data) lane = rng_() & ((1ull << kLaneBits) - 1);
    return data;
  }

  // A read burst as the DRAM sends it: encoded data and EDC words.
  Frame data_frame(const Burst& data) const {
    Frame frame;
    frame.tag = kTagData;
    for (int lane = 0; lane < kDqLanes; lane++) frame.lanes[lane] = code_.encode(data[lane]);
    for (int group = 0; group < kGroups; group++) {
      frame.lanes[kDqLanes + group] = code_.encode(code_.edc_word(code_.crc(data.data(), group)));
    }
    return frame;
  }

  // The returned CRC of a write: EDC words of the data, DQ lanes idle at the
  // middle level.
  Frame wcrc_frame(const Burst& data) const {
    Frame frame;
    frame.tag = kTagWcrc;
    for (int lane = 0; lane < kDqLanes; lane++) {
      for (int sym = 0; sym < kSyms; sym++) frame.lanes[lane].sym[sym] = kZero;
    }
    for (int group = 0; group < kGroups; group++) {
      frame.lanes[kDqLanes + group] = code_.encode(code_.edc_word(code_.crc(data.data(), group)));
    }
    return frame;
  }

  // Replace one pair of a lane with another legal pair.
  void change_pair(LaneSyms* lane, int pair) {
    int first = lane->sym[2 * pair];
    int second = lane->sym[2 * pair + 1];
    int value = code_.pair_value(first, second);
    int other = (value + 1 + static_cast<int>(rng_() % 7)) & 7;
    lane->sym[2 * pair] = static_cast<uint8_t>(code_.first(other));
    lane->sym[2 * pair + 1] = static_cast<uint8_t>(code_.second(other));
  }

  // The reset falls between clock edges, as an asynchronous reset does.
  void reset(int cycles) {
    dut_->rst_n = 1;
    dut_->eval();
    dut_->rst_n = 0;
    drive_idle();
    for (int cycle = 0; cycle < cycles; cycle++) {
      dut_->clk = 0;
      dut_->eval();
      check_reset_outputs();
      dut_->clk = 1;
      dut_->eval();
    }
    dut_->rst_n = 1;
    clear_model();
  }

  // Reset in mid-traffic drops every scheduled burst and every expectation.
  void reset_now(int cycles) {
    writes_.clear();
    frames_.clear();
    reset(cycles);
  }

  void run(uint64_t cycles) {
    for (uint64_t count = 0; count < cycles; count++) step();
  }

  void drain() { run(kLongestReturn + 2 * kMaxLatency); }

  void finish() {
    drain();
    if (!main_.empty() || pend_ != 0 || !ill_.empty() || !rd_.empty() || !tx_.empty() ||
        !err_.empty()) {
      fail("results still owed at the end of the test");
    }
  }

  void fail(const std::string& text) {
    if (errors_ < 20) {
      std::printf("ERROR cycle %llu: %s\n", (unsigned long long)cycle_, text.c_str());
    }
    errors_++;
  }

 private:
  void drive_idle() {
    dut_->dfi_wrdata_en = 0;
    dut_->aln_rx_valid = 0;
    dut_->aln_tag_err = 0;
    dut_->aln_rx_tag = 0;
    dut_->aln_busy = edc_busy_ ? kEdcBusy : 0;
    for (int word = 0; word < kDqLanes * kLaneBits / 32; word++) {
      dut_->dfi_wrdata[word] = static_cast<uint32_t>(rng_());
    }
    for (int word = 0; word < kRxLanes * 80 / 32; word++) {
      dut_->aln_rx_sym[word] = static_cast<uint32_t>(rng_());
    }
  }

  void clear_model() {
    queue_.clear();
    push_at_.clear();
    tx_.clear();
    rd_.clear();
    ill_.clear();
    ill_frame_.clear();
    main_.clear();
    err_.clear();
    pend_ = 0;
  }

  void check_reset_outputs() {
    if (dut_->cod_tx_valid || dut_->dfi_rddata_valid || dut_->dfi_rddata_err ||
        dut_->cod_ill_valid || dut_->cod_crc_valid || dut_->cod_wq_err) {
      fail("control output high in reset");
    }
  }

  // --------------------------------------------------------------------------
  // One clock: drive, model, check, edge
  // --------------------------------------------------------------------------
  void step() {
    drive_idle();
    auto write = writes_.find(cycle_);
    if (write != writes_.end()) {
      dut_->dfi_wrdata_en = 1;
      for (int lane = 0; lane < kDqLanes; lane++) {
        set_bits(dut_->dfi_wrdata.data(), lane * kLaneBits, kLaneBits, write->second[lane]);
      }
      model_write(write->second);
      writes_.erase(write);
    }

    bool pop = false;
    auto frame = frames_.find(cycle_);
    if (frame != frames_.end()) {
      const Frame& burst = frame->second;
      dut_->aln_rx_valid = 1;
      dut_->aln_rx_tag = burst.tag;
      dut_->aln_tag_err = burst.tag_err;
      for (int lane = 0; lane < kRxLanes; lane++) {
        for (int sym = 0; sym < kSyms; sym++) {
          set_bits(dut_->aln_rx_sym.data(), lane * 80 + 2 * sym, 2, burst.lanes[lane].sym[sym]);
        }
      }
      pop = burst.tag == kTagWcrc || burst.tag_err;
    }

    // Queue, one push and one pop a clock, or a flush of stale entries after
    // kStaleClocks clocks with the EDC lanes idle
    bool push = push_at_.count(cycle_) != 0;
    bool had_entry = !queue_.empty();
    CrcPair head = had_entry ? queue_.front() : CrcPair{};
    bool flush = edc_idle_ == kStaleClocks && had_entry;
    bool pop_ok = pop && had_entry;
    bool push_ok = push && (queue_.size() < kQueueDepth || pop_ok);
    if (flush) {
      queue_.clear();
      err_.push_back(cycle_);
    } else {
      if (pop_ok) queue_.pop_front();
      if (push_ok) queue_.push_back(push_at_[cycle_]);
      if ((pop && !had_entry) || (push && !push_ok)) err_.push_back(cycle_);
    }
    push_at_.erase(cycle_);
    edc_idle_ = edc_busy_ ? 0 : std::min(edc_idle_ + 1, kStaleClocks);

    if (frame != frames_.end()) {
      model_frame(frame->second, had_entry, head);
      frames_.erase(frame);
    }

    dut_->clk = 0;
    dut_->eval();
    check_outputs();
    dut_->clk = 1;
    dut_->eval();
    cycle_++;
  }

  // --------------------------------------------------------------------------
  // Model
  // --------------------------------------------------------------------------
  void model_write(const Burst& data) {
    std::array<LaneSyms, kDqLanes> syms;
    for (int lane = 0; lane < kDqLanes; lane++) syms[lane] = code_.encode(data[lane]);
    tx_[cycle_ + kTxLatency] = syms;
    CrcPair crc;
    for (int group = 0; group < kGroups; group++) crc[group] = code_.crc(data.data(), group);
    push_at_[cycle_ + kTxLatency] = crc;
  }

  void model_frame(const Frame& frame, bool had_entry, const CrcPair& head) {
    uint64_t words[kRxLanes];
    int counts[kRxLanes];
    for (int lane = 0; lane < kRxLanes; lane++) {
      words[lane] = code_.decode(frame.lanes[lane], &counts[lane]);
    }

    bool is_data = frame.tag == kTagData;
    bool is_wcrc = frame.tag == kTagWcrc;
    bool coll = frame.tag_err && !is_wcrc;

    if (is_data || is_wcrc) {
      std::array<int, kRxLanes> ill;
      for (int lane = 0; lane < kRxLanes; lane++) {
        ill[lane] = (is_wcrc && lane < kDqLanes) ? 0 : counts[lane];
      }
      ill_.push_back(ill);
      ill_frame_.push_back(cycle_);
    }

    if (is_data) {
      int fail = 0;
      for (int group = 0; group < kGroups; group++) {
        uint64_t expect = code_.edc_word(code_.crc(words, group));
        if (words[kDqLanes + group] != expect) fail |= 1 << group;
      }
      bool dq_illegal = false;
      for (int lane = 0; lane < kDqLanes; lane++) dq_illegal |= counts[lane] != 0;
      ReadOut out;
      for (int lane = 0; lane < kDqLanes; lane++) out.data[lane] = words[lane];
      out.err = dq_illegal || fail != 0;
      rd_[cycle_ + kRdLatency] = out;
      main_.push_back({cycle_, {false, fail}, coll});
    } else if (is_wcrc) {
      int fail = 3;
      if (had_entry) {
        fail = 0;
        for (int group = 0; group < kGroups; group++) {
          if (words[kDqLanes + group] != code_.edc_word(head[group])) fail |= 1 << group;
        }
      }
      main_.push_back({cycle_, {true, fail}, false});
    } else if (coll) {
      main_.push_back({cycle_, {true, 3}, false});
    }
  }

  // --------------------------------------------------------------------------
  // Checks
  // --------------------------------------------------------------------------
  void check_outputs() {
    check_tx();
    check_read();
    check_ill();
    check_crc();
    check_wq_err();
  }

  void check_tx() {
    auto expect = tx_.find(cycle_);
    checks_++;
    if (expect == tx_.end()) {
      if (dut_->cod_tx_valid) fail("cod_tx_valid without a write");
      return;
    }
    if (!dut_->cod_tx_valid) {
      fail("cod_tx_valid missing");
    } else {
      for (int lane = 0; lane < kDqLanes; lane++) {
        for (int sym = 0; sym < kSyms; sym++) {
          int got = static_cast<int>(get_bits(dut_->cod_tx_sym.data(), lane * 80 + 2 * sym, 2));
          if (got != expect->second[lane].sym[sym]) {
            fail("cod_tx_sym lane " + std::to_string(lane) + " symbol " + std::to_string(sym));
            lane = kDqLanes;
            break;
          }
        }
      }
    }
    tx_.erase(expect);
  }

  void check_read() {
    auto expect = rd_.find(cycle_);
    checks_++;
    if (expect == rd_.end()) {
      if (dut_->dfi_rddata_valid) fail("dfi_rddata_valid without a DATA burst");
      if (dut_->dfi_rddata_err) fail("dfi_rddata_err without a DATA burst");
      return;
    }
    if (!dut_->dfi_rddata_valid) {
      fail("dfi_rddata_valid missing");
    } else {
      for (int lane = 0; lane < kDqLanes; lane++) {
        uint64_t got = get_bits(dut_->dfi_rddata.data(), lane * kLaneBits, kLaneBits);
        if (got != expect->second.data[lane]) {
          fail("dfi_rddata lane " + std::to_string(lane));
          break;
        }
      }
      if (dut_->dfi_rddata_err != expect->second.err) {
        fail("dfi_rddata_err " + std::to_string(dut_->dfi_rddata_err) + " expected " +
             std::to_string(expect->second.err));
      }
    }
    rd_.erase(expect);
  }

  void check_ill() {
    if (!dut_->cod_ill_valid) {
      uint64_t bound = ill_latency_ > 0 ? ill_latency_ : kMaxLatency;
      if (!ill_.empty() && cycle_ > ill_frame_.front() + bound) {
        fail("cod_ill_valid missing");
        ill_.pop_front();
        ill_frame_.pop_front();
      }
      return;
    }
    checks_++;
    if (ill_.empty()) {
      fail("cod_ill_valid without a DATA or WCRC burst");
      return;
    }
    // Latency of the first count sets the rule for the rest.
    int latency = static_cast<int>(cycle_ - ill_frame_.front());
    if (ill_latency_ == 0) {
      ill_latency_ = latency;
      if (latency < 1 || latency > kMaxLatency) fail("illegal count latency out of bound");
    } else if (latency != ill_latency_) {
      fail("illegal count latency changed");
    }
    for (int lane = 0; lane < kRxLanes; lane++) {
      int got = static_cast<int>(get_bits(dut_->cod_ill_cnt.data(), lane * 5, 5));
      if (got != ill_.front()[lane]) {
        fail("cod_ill_cnt lane " + std::to_string(lane) + " is " + std::to_string(got) +
             " expected " + std::to_string(ill_.front()[lane]));
      }
    }
    ill_.pop_front();
    ill_frame_.pop_front();
  }

  void check_crc() {
    // Latency of the first result sets the rule for the rest.
    if (crc_latency_ == 0 && dut_->cod_crc_valid && !main_.empty()) {
      crc_latency_ = static_cast<int>(cycle_ - main_.front().frame_cycle);
      if (crc_latency_ < 1 || crc_latency_ > kMaxLatency) fail("CRC result latency out of bound");
    }
    bool have_main = crc_latency_ > 0 && !main_.empty() &&
                     main_.front().frame_cycle + crc_latency_ == cycle_;
    if (crc_latency_ == 0 && !main_.empty() && cycle_ > main_.front().frame_cycle + kMaxLatency) {
      fail("no CRC result");
      main_.pop_front();
      return;
    }
    if (have_main) {
      checks_++;
      MainResult expect = main_.front();
      main_.pop_front();
      if (!dut_->cod_crc_valid) {
        fail("cod_crc_valid missing");
      } else if (dut_->cod_crc_write != expect.result.write ||
                 dut_->cod_crc_fail != expect.result.fail) {
        fail("CRC result write " + std::to_string(dut_->cod_crc_write) + " fail " +
             std::to_string(dut_->cod_crc_fail) + ", expected write " +
             std::to_string(expect.result.write) + " fail " + std::to_string(expect.result.fail));
      }
      if (expect.owes_write) pend_next_++;
    } else if (pend_ > 0) {
      checks_++;
      pend_--;
      if (!dut_->cod_crc_valid || !dut_->cod_crc_write || dut_->cod_crc_fail != 3) {
        fail("deferred write failure of a collision missing");
      }
    } else if (dut_->cod_crc_valid && crc_latency_ > 0) {
      fail("cod_crc_valid without a result owed");
    }
    pend_ += pend_next_;
    pend_next_ = 0;
  }

  void check_wq_err() {
    if (dut_->cod_wq_err) {
      checks_++;
      if (err_.empty()) {
        fail("cod_wq_err without an overflow or underflow");
        return;
      }
      if (cycle_ <= err_.front() || cycle_ > err_.front() + kMaxLatency) {
        fail("cod_wq_err out of time");
      }
      err_.pop_front();
    } else if (!err_.empty() && cycle_ > err_.front() + kMaxLatency) {
      fail("cod_wq_err missing");
      err_.pop_front();
    }
  }

  Vpk_cod* dut_;
  const CodeRef& code_;
  std::mt19937_64 rng_;
  uint64_t cycle_ = 0;
  int errors_ = 0;
  int checks_ = 0;

  std::map<uint64_t, Burst> writes_;
  std::map<uint64_t, Frame> frames_;
  std::deque<CrcPair> queue_;
  bool edc_busy_ = true;
  int edc_idle_ = 0;
  std::map<uint64_t, CrcPair> push_at_;
  std::map<uint64_t, std::array<LaneSyms, kDqLanes>> tx_;
  std::map<uint64_t, ReadOut> rd_;
  std::deque<std::array<int, kRxLanes>> ill_;
  std::deque<uint64_t> ill_frame_;
  int ill_latency_ = 0;
  std::deque<MainResult> main_;
  std::deque<uint64_t> err_;
  int crc_latency_ = 0;
  int pend_ = 0;
  int pend_next_ = 0;
};

// ----------------------------------------------------------------------------
// Tests
// ----------------------------------------------------------------------------

// Every value in every pair position of every lane, then random bursts
void test_encode(Bench& bench) {
  uint64_t start = bench.now() + 2;
  for (int round = 0; round < 8; round++) {
    Burst data{};
    for (int lane = 0; lane < kDqLanes; lane++) {
      for (int pair = 0; pair < kPairs; pair++) {
        uint64_t value = static_cast<uint64_t>((round + pair + 3 * lane) & 7);
        data[lane] |= value << (3 * pair);
      }
    }
    bench.write_at(start + round, data);
    bench.frame_at(start + round + 20, bench.wcrc_frame(data));
  }
  start += 40;
  for (int burst = 0; burst < 100; burst++) {
    uint64_t cycle = start + burst + (bench.rng()() % 4 == 0 ? 1 : 0) * burst;
    Burst data = bench.random_burst();
    bench.write_at(cycle, data);
    bench.frame_at(cycle + 30, bench.wcrc_frame(data));
  }
  bench.run(400);
  bench.finish();
}

// Every two-symbol combination in every pair position of every lane
void test_decode(Bench& bench) {
  uint64_t start = bench.now() + 2;
  for (int round = 0; round < 16; round++) {
    Frame frame;
    frame.tag = kTagData;
    for (int lane = 0; lane < kRxLanes; lane++) {
      for (int pair = 0; pair < kPairs; pair++) {
        int combo = (round + pair + 5 * lane) & 15;
        frame.lanes[lane].sym[2 * pair] = static_cast<uint8_t>(combo & 3);
        frame.lanes[lane].sym[2 * pair + 1] = static_cast<uint8_t>(combo >> 2);
      }
    }
    bench.frame_at(start + round, frame);
  }

  // Clean bursts, then bursts with a few bad pairs on random lanes
  start += 20;
  for (int burst = 0; burst < 200; burst++) {
    Frame frame = bench.data_frame(bench.random_burst());
    if (burst >= 100) {
      int bad = static_cast<int>(bench.rng()() % 4);
      for (int count = 0; count < bad; count++) {
        int lane = static_cast<int>(bench.rng()() % kRxLanes);
        int pair = static_cast<int>(bench.rng()() % kPairs);
        if (bench.rng()() & 1) {
          frame.lanes[lane].sym[2 * pair] = static_cast<uint8_t>(bench.code().illegal_first());
          frame.lanes[lane].sym[2 * pair + 1] = static_cast<uint8_t>(bench.code().illegal_second());
        } else {
          frame.lanes[lane].sym[2 * pair + (bench.rng()() & 1)] = kBubble;
        }
      }
    }
    bench.frame_at(start + burst + (burst % 7 == 3 ? 1 : 0) * 2, frame);
  }
  bench.run(500);
  bench.finish();
}

// Read CRC against the bit-serial reference: clean bursts, fixed patterns,
// single changed pairs in data, CRC and hold bits.
void test_crc(Bench& bench) {
  uint64_t cycle = bench.now() + 2;
  Burst zeros{};
  Burst ones;
  for (auto& lane : ones) lane = (1ull << kLaneBits) - 1;
  bench.frame_at(cycle++, bench.data_frame(zeros));
  bench.frame_at(cycle++, bench.data_frame(ones));

  for (int burst = 0; burst < 400; burst++) {
    Frame frame = bench.data_frame(bench.random_burst());
    int kind = burst % 4;
    if (kind == 1) {
      int lane = static_cast<int>(bench.rng()() % kDqLanes);
      bench.change_pair(&frame.lanes[lane], static_cast<int>(bench.rng()() % kPairs));
    } else if (kind == 2) {
      int group = static_cast<int>(bench.rng()() % kGroups);
      int crc_pairs = (bench.code().crc_width() + 2) / 3;
      int pair = static_cast<int>(bench.rng()() % crc_pairs);
      bench.change_pair(&frame.lanes[kDqLanes + group], pair);
    } else if (kind == 3) {
      int group = static_cast<int>(bench.rng()() % kGroups);
      int first_hold = (bench.code().crc_width() + 2) / 3;
      int pair = first_hold + static_cast<int>(bench.rng()() % (kPairs - first_hold));
      bench.change_pair(&frame.lanes[kDqLanes + group], pair);
    }
    bench.frame_at(cycle, frame);
    cycle += 1 + (bench.rng()() % 3 == 0 ? 1 : 0);
  }
  bench.run(cycle - bench.now() + 10);
  bench.finish();
}

// Write CRC queue: back-to-back writes, returns after short, medium and the
// longest delay, corrupted returns, DATA bursts between returns, and
// collisions on DATA and TRAIN bursts.
void test_queue(Bench& bench) {
  const int delays[] = {4, 12, 40, kLongestReturn - 3};
  for (int delay : delays) {
    uint64_t start = bench.now() + 2;
    int count = kLongestReturn - 3;
    for (int burst = 0; burst < count; burst++) {
      Burst data = bench.random_burst();
      bench.write_at(start + burst, data);
      Frame ret = bench.wcrc_frame(data);
      if (burst % 9 == 4) {
        int group = burst & 1;
        bench.change_pair(&ret.lanes[kDqLanes + group], static_cast<int>(bench.rng()() % kPairs));
      }
      if (burst % 13 == 6) {
        // The return meets a read burst and is framed as that read.
        Frame read = bench.data_frame(bench.random_burst());
        read.tag_err = true;
        read.lanes[kDqLanes] = ret.lanes[kDqLanes];
        bench.frame_at(start + burst + 3 + delay, read);
      } else if (burst % 17 == 8) {
        Frame train = bench.data_frame(bench.random_burst());
        train.tag = kTagTrain;
        train.tag_err = true;
        bench.frame_at(start + burst + 3 + delay, train);
      } else {
        bench.frame_at(start + burst + 3 + delay, ret);
      }
    }
    bench.run(count + delay + 30);
  }

  // Runs of collisions on back-to-back DATA bursts defer their write results.
  uint64_t start = bench.now() + 2;
  for (int burst = 0; burst < 12; burst++) {
    Burst data = bench.random_burst();
    bench.write_at(start + burst, data);
    Frame read = bench.data_frame(bench.random_burst());
    read.tag_err = true;
    bench.frame_at(start + burst + 20, read);
  }
  for (int burst = 0; burst < 6; burst++) {
    bench.frame_at(start + 32 + burst, bench.data_frame(bench.random_burst()));
  }
  bench.run(80);
  bench.finish();
}

// Write data with no WR behind it: the stale entries are flushed and
// flagged, and a proper write afterwards compares clean
void test_queue_stale(Bench& bench) {
  uint64_t start = bench.now() + 2;
  bench.set_edc_busy(false);
  bench.write_at(start, bench.random_burst());
  bench.write_at(start + 1, bench.random_burst());
  bench.run(20);
  bench.set_edc_busy(true);
  start = bench.now() + 2;
  Burst data = bench.random_burst();
  bench.write_at(start, data);
  bench.frame_at(start + 30, bench.wcrc_frame(data));
  bench.run(60);
  bench.finish();
}

// Underflow and overflow, with the checker told to expect them
void test_queue_errors(Bench& bench) {
  uint64_t start = bench.now() + 2;
  bench.frame_at(start, bench.wcrc_frame(bench.random_burst()));
  Frame read = bench.data_frame(bench.random_burst());
  read.tag_err = true;
  bench.frame_at(start + 3, read);
  Frame train = bench.data_frame(bench.random_burst());
  train.tag = kTagTrain;
  train.tag_err = true;
  bench.frame_at(start + 5, train);
  bench.run(20);

  start = bench.now() + 2;
  std::vector<Burst> sent;
  for (int burst = 0; burst < kQueueDepth + 3; burst++) {
    Burst data = bench.random_burst();
    sent.push_back(data);
    bench.write_at(start + burst, data);
  }
  bench.run(kQueueDepth + 10);
  start = bench.now() + 2;
  for (int burst = 0; burst < kQueueDepth + 1; burst++) {
    bench.frame_at(start + burst, bench.wcrc_frame(sent[burst]));
  }
  bench.run(kQueueDepth + 20);
  bench.finish();
}

// Random traffic at a random return delay: writes, returns, read and
// training bursts, collisions where a return meets a read, bad pairs.
void random_traffic(Bench& bench, uint64_t cycles, int delay) {
  uint64_t start = bench.now() + 2;
  for (uint64_t cycle = start; cycle < start + cycles; cycle++) {
    // Reads are framed in the slot that a return of this clock's write
    // would take, so the two meet now and then.
    uint64_t slot = cycle + 3 + delay;
    if (bench.rng()() % 100 < 30 && bench.frame_free(slot)) {
      Frame read = bench.data_frame(bench.random_burst());
      if (bench.rng()() % 8 == 0) read.tag = kTagTrain;
      if (bench.rng()() % 6 == 0) {
        int lane = static_cast<int>(bench.rng()() % kRxLanes);
        int pair = static_cast<int>(bench.rng()() % kPairs);
        read.lanes[lane].sym[2 * pair + (bench.rng()() & 1)] = kBubble;
      }
      bench.frame_at(slot, read);
    }
    if (bench.rng()() % 100 < 45) {
      Burst data = bench.random_burst();
      bench.write_at(cycle, data);
      Frame ret = bench.wcrc_frame(data);
      if (bench.rng()() % 20 == 0) {
        int lane = kDqLanes + static_cast<int>(bench.rng()() & 1);
        bench.change_pair(&ret.lanes[lane], static_cast<int>(bench.rng()() % kPairs));
      }
      if (bench.frame_free(slot)) {
        bench.frame_at(slot, ret);
      } else {
        // The read holds the slot: both are framed as the read.
        Frame read = bench.frame_copy(slot);
        read.tag_err = true;
        read.lanes[kDqLanes] = ret.lanes[kDqLanes];
        bench.frame_at(slot, read);
      }
    }
  }
  bench.run(cycles + 2);
}

void test_random(Bench& bench) {
  for (int round = 0; round < 4; round++) {
    int delay = 1 + static_cast<int>(bench.rng()() % (kLongestReturn - 3));
    random_traffic(bench, 3000, delay);
    bench.drain();
  }
  bench.finish();
}

// Reset in mid-traffic, then a write and a read in the first clock after it
void test_reset(Bench& bench) {
  random_traffic(bench, 500, 20);
  bench.reset_now(3);
  uint64_t start = bench.now();
  Burst data = bench.random_burst();
  bench.write_at(start, data);
  bench.frame_at(start, bench.data_frame(bench.random_burst()));
  bench.frame_at(start + 30, bench.wcrc_frame(data));
  bench.run(60);
  random_traffic(bench, 500, 33);
  bench.finish();
}

const std::map<std::string, std::function<void(Bench&)>> kTests = {
    {"encode", test_encode},       {"decode", test_decode}, {"crc", test_crc},
    {"queue", test_queue},         {"queue_errors", test_queue_errors},
    {"queue_stale", test_queue_stale},
    {"random", test_random},       {"reset", test_reset},
};

}  // namespace

// ----------------------------------------------------------------------------
// Main
// ----------------------------------------------------------------------------
int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);

  // The match buffer is reused by every call, so copy each value at once.
  auto plus_value = [&](const char* name) {
    std::string prefix = std::string(name) + "=";
    std::string match = context->commandArgsPlusMatch(prefix.c_str());
    return match.size() > prefix.size() + 1 ? match.substr(prefix.size() + 1) : std::string();
  };
  std::string test = plus_value("test");
  std::string code_path = plus_value("code");
  std::string seed_text = plus_value("seed");
  uint64_t seed = seed_text.empty() ? 1 : std::stoull(seed_text);

  if (!kTests.count(test)) {
    std::printf("usage: +test=NAME +code=PK_CODE_VH [+seed=N], NAME one of:");
    for (const auto& entry : kTests) std::printf(" %s", entry.first.c_str());
    std::printf("\n");
    return 2;
  }

  CodeRef code;
  std::string error;
  if (code_path.empty() || !code.load(code_path, &error)) {
    std::printf("ERROR: code file: %s\n", code_path.empty() ? "no +code= given" : error.c_str());
    return 2;
  }

  Bench bench(context.get(), code, seed);
  bench.reset(4);
  kTests.at(test)(bench);

#if VM_COVERAGE
  std::string cov_path = plus_value("cov");
  context->coveragep()->write(cov_path.empty() ? "coverage.dat" : cov_path.c_str());
#endif

  std::printf("%s: %d checks, %d errors (CRC-%d, seed %llu)\n", test.c_str(), bench.checks(),
              bench.errors(), code.crc_width(), (unsigned long long)seed);
  if (bench.errors() != 0 || bench.checks() == 0) {
    std::printf("FAIL %s\n", test.c_str());
    return 1;
  }
  std::printf("PASS %s\n", test.c_str());
  return 0;
}

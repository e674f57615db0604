// ============================================================================
// ctrl.h : memory controller model on the DFI side
// ============================================================================
#ifndef PK_TB_CTRL_H
#define PK_TB_CTRL_H

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <random>
#include <vector>

#include "code.h"
#include "dram.h"

namespace pk {

class Harness;

// How the controller answers dfi_phyupd_req
enum class Grant {
  Prompt,         // in the clock the request is first seen
  Late,           // grant_delay clocks after the request rose
  Deny,           // never
  AtTimeout,      // in the clock the response timeout expires
  AfterWithdraw,  // in the first clock after a withdrawal, a rule break
  AfterWrite,     // a WR in the clock the request is seen, the grant next
  WithRefresh,    // in the clock of the controller's next REF, a rule break
  RefreshDue      // in the clock its next REF is due, leaving that REF to the slice
};

struct CtrlConfig {
  bool   traffic          = false;  // random RD and WR
  double occupancy        = 0.7;    // of the clocks the controller owns
  int    max_run          = 8;      // back-to-back bursts per run, 1..max_run
  double read_share       = 0.5;
  int    addresses        = 256;
  bool   refresh          = true;  // REF every tREFI
  bool   refresh_first    = false;  // REF first when the slice returns the bus
  Grant  grant            = Grant::Prompt;
  int    grant_delay      = 4;
  int    release          = 0;  // clocks from the request falling to ack low
  int    resp_timeout     = 256;
  int    ack_latency      = 4;
  bool   check_error_flag = true;
  int    hazard           = 40;  // clocks between a write and a read of one address

  // One RD or WR in every clock the controller owns the bus, over
  // stream_count addresses from stream_base, after any queued command
  int      stream       = kOpNop;
  uint32_t stream_base  = 0;
  int      stream_count = 64;

  // Rule breaks inside a granted window
  bool ignore_ack = false;  // commands go on while the acknowledge is high
  int  ack_pulse  = 0;      // clocks of acknowledge before it drops early, 0 for never
};

// One update window as the controller saw it
struct UpdateWindow {
  int     type      = 0;
  int64_t rise      = -1;
  int64_t ack       = -1;  // first clock with ack high
  int64_t fall      = -1;  // first clock with the request low
  int64_t release   = -1;  // first clock with ack low again
  int64_t last_cmd  = -1;  // last command before the ack
  int64_t first_cmd = -1;  // first command after the release
  bool    granted   = false;
  int     blocked() const {
        return (last_cmd >= 0 && first_cmd >= 0) ? static_cast<int>(first_cmd - last_cmd) : -1;
  }
};

// A read burst as returned on the DFI
struct ReadReturn {
  int64_t  issue      = 0;
  int64_t  dram_clock = 0;
  int64_t  clock      = 0;
  uint32_t addr       = 0;
  Burst    data{};
  Burst    expected{};
  bool     known    = false;  // expected holds what was written
  bool     err      = false;
  bool     eye_open = false;  // every lane open and settled at the sample
};

class Controller {
 public:
  explicit Controller(Harness& harness);

  CtrlConfig& config() { return config_; }
  void        set_latency(int wrlat, int rdlat);
  int         wrlat() const { return wrlat_; }
  int         rdlat() const { return rdlat_; }

  // Called by the harness
  void step();
  void on_reset();
  void on_dram_write(const DramWriteRecord& record);
  void finish();

  // Directed traffic, issued in order as the rules allow
  void write(uint32_t addr, const Burst& data);
  void read(uint32_t addr);
  bool drain(uint64_t limit = 20000);  // queue empty and every read back
  bool quiet() const;

  // A command in the next clock, outside every rule
  void raw_command(int op, uint32_t addr);

  // Write data in the given clock with no WR behind it
  void stray_wrdata(int64_t clock, const Burst& data);

  Burst        random_burst();
  bool         written(uint32_t addr) const { return memory_.count(addr) != 0; }
  const Burst& memory(uint32_t addr) const { return memory_.at(addr).data; }

  // Checks a test takes over from the default data and flag checks
  std::function<bool(const ReadReturn&)> read_hook;

  // Statistics
  const std::vector<UpdateWindow>& windows() const { return windows_; }
  uint64_t                         reads() const { return reads_; }
  uint64_t                         writes() const { return writes_; }
  uint64_t                         reads_checked() const { return reads_checked_; }
  uint64_t                         reads_unchecked() const { return reads_unchecked_; }
  uint64_t                         mismatches() const { return mismatches_; }
  uint64_t                         owned_clocks() const { return owned_clocks_; }
  uint64_t                         busy_clocks() const { return busy_clocks_; }
  uint64_t                         refreshes() const { return refreshes_; }
  int                              max_blocked() const;

 private:
  struct Pending {
    int      op;
    uint32_t addr;
    Burst    data;
  };
  struct Expect {
    int64_t  issue;
    int64_t  due;
    uint32_t addr;
    Burst    data;
    bool     known;
  };
  struct Stored {
    Burst   data{};
    bool    clean   = true;
    int64_t written = -1000000;
  };
  struct Reserve {
    bool dq_read   = false;
    bool dq_write  = false;
    bool edc_read  = false;
    bool edc_write = false;
  };

  bool owns_bus(int64_t clock) const;
  bool can_issue(int op, uint32_t addr, int64_t clock) const;
  void issue(int op, uint32_t addr, const Burst* data, int64_t clock);
  bool pick_random(int64_t clock, int& op, uint32_t& addr);
  void handle_update(int64_t clock);
  void handle_read_data(int64_t clock);
  void start_gap();

  Harness&        harness_;
  CtrlConfig      config_;
  std::mt19937_64 rng_;
  int             wrlat_ = 0;
  int             rdlat_ = 17;

  // Pins of the current clock
  bool ack_ = false;

  std::deque<Pending>                   queue_;
  std::deque<Expect>                    expects_;
  std::map<int64_t, Burst>              wrdata_;   // clock of dfi_wrdata_en
  std::map<int64_t, Reserve>            reserve_;  // DFI-relative pin intervals
  std::map<uint32_t, Stored>            memory_;
  std::map<uint32_t, int64_t>           last_read_;
  std::deque<std::pair<int64_t, Burst>> write_checks_;  // DRAM clock, data sent
  int64_t                               last_ref_       = -1;
  int64_t                               gap_until_      = -1;
  bool                                  raw_pending_    = false;
  bool                                  before_init_ok_ = false;
  bool                                  init_seen_      = false;
  bool                                  ref_owed_       = false;
  int                                   raw_op_         = 0;
  uint32_t                              raw_addr_       = 0;

  // Random traffic schedule
  int  run_left_ = 0;
  int  gap_left_ = 0;
  bool run_read_ = true;

  uint64_t stream_next_ = 0;  // index of the next stream address

  // Update handshake
  bool                      req_seen_       = false;
  bool                      write_then_ack_ = false;
  bool                      granting_       = false;
  bool                      dropped_        = false;  // acknowledge dropped early
  bool                      ref_with_ack_   = false;
  int64_t                   req_rise_       = -1;
  int64_t                   req_fall_       = -1;
  int64_t                   last_cmd_       = -1;
  bool                      window_open_    = false;
  UpdateWindow              window_;
  std::vector<UpdateWindow> windows_;

  uint64_t reads_ = 0, writes_ = 0, reads_checked_ = 0, reads_unchecked_ = 0;
  uint64_t mismatches_ = 0, owned_clocks_ = 0, busy_clocks_ = 0, refreshes_ = 0;
};

}  // namespace pk

#endif

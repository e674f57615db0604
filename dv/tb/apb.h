// ============================================================================
// apb.h : APB3 master driving the slice register port
// ============================================================================
#ifndef PK_TB_APB_H
#define PK_TB_APB_H

#include <cstdint>

namespace pk {

class Harness;

// Pin values driven in the current clock and sampled before its edge
struct ApbPins {
  bool     psel    = false;
  bool     penable = false;
  bool     pwrite  = false;
  uint16_t paddr   = 0;
  uint32_t pwdata  = 0;
  bool     pready  = false;
  bool     pslverr = false;
  uint32_t prdata  = 0;
};

class Apb {
 public:
  explicit Apb(Harness& harness) : harness_(harness) {}

  uint32_t read(uint16_t addr, bool* error = nullptr);
  void     write(uint16_t addr, uint32_t data, bool* error = nullptr);

  // Checked forms: a pslverr or a stuck access fails the test
  uint32_t rd(uint16_t addr);
  void     wr(uint16_t addr, uint32_t data);

  // Lane registers
  uint32_t lane_rd(int lane, uint16_t offset);
  void     lane_wr(int lane, uint16_t offset, uint32_t data);

  // Read-modify-write of a field
  void field(uint16_t addr, int lsb, int width, uint32_t value);

  ApbPins& pins() { return pins_; }
  uint64_t accesses() const { return accesses_; }

  // Clocks an access waits for pready before it is declared stuck
  static constexpr int kWaitLimit = 16;

 private:
  bool access(uint16_t addr, bool write, uint32_t wdata, uint32_t* rdata);

  Harness& harness_;
  ApbPins  pins_;
  uint64_t accesses_ = 0;
};

}  // namespace pk

#endif

// ============================================================================
// apb.cpp : APB3 master driving the slice register port
// ============================================================================
#include "apb.h"

#include "harness.h"
#include "pk_regs.h"

namespace pk {

bool Apb::access(uint16_t addr, bool write, uint32_t wdata, uint32_t* rdata) {
  // Setup phase
  pins_.psel    = true;
  pins_.penable = false;
  pins_.pwrite  = write;
  pins_.paddr   = addr;
  pins_.pwdata  = write ? wdata : 0;
  harness_.tick();

  // Access phase, held until pready
  pins_.penable = true;
  bool error    = false;
  int  waited   = 0;
  for (;;) {
    harness_.tick();
    if (pins_.pready) {
      error = pins_.pslverr;
      if (rdata) *rdata = pins_.prdata;
      break;
    }
    if (++waited >= kWaitLimit) {
      harness_.fail("APB %s 0x%04x: no pready after %d clocks", write ? "write" : "read", addr,
                    kWaitLimit);
      error = true;
      if (rdata) *rdata = 0;
      break;
    }
  }

  pins_.psel    = false;
  pins_.penable = false;
  pins_.pwrite  = false;
  ++accesses_;
  return error;
}

uint32_t Apb::read(uint16_t addr, bool* error) {
  uint32_t data = 0;
  bool     err  = access(addr, false, 0, &data);
  if (error) *error = err;
  return data;
}

void Apb::write(uint16_t addr, uint32_t data, bool* error) {
  bool err = access(addr, true, data, nullptr);
  if (error) *error = err;
}

uint32_t Apb::rd(uint16_t addr) {
  bool     err  = false;
  uint32_t data = read(addr, &err);
  if (err) harness_.fail("APB read 0x%04x: pslverr", addr);
  return data;
}

void Apb::wr(uint16_t addr, uint32_t data) {
  bool err = false;
  write(addr, data, &err);
  if (err) harness_.fail("APB write 0x%04x: pslverr", addr);
}

uint32_t Apb::lane_rd(int lane, uint16_t offset) {
  return rd(static_cast<uint16_t>(PK_LANE_BASE(lane) + offset));
}

void Apb::lane_wr(int lane, uint16_t offset, uint32_t data) {
  wr(static_cast<uint16_t>(PK_LANE_BASE(lane) + offset), data);
}

void Apb::field(uint16_t addr, int lsb, int width, uint32_t value) {
  uint32_t mask = (width >= 32 ? 0xFFFFFFFFu : ((1u << width) - 1u)) << lsb;
  uint32_t old  = rd(addr);
  wr(addr, (old & ~mask) | ((value << lsb) & mask));
}

}  // namespace pk

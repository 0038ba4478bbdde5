#include <cstdio>

#include "top_bench.h"

namespace prs_tb {

namespace {

struct RegReset {
  uint32_t addr;
  uint32_t value;
  const char *name;
};

const RegReset reset_table[] = {
    {PRS_ID, PRS_ID_VALUE, "ID"},
    {PRS_VERSION, PRS_VERSION_VALUE, "VERSION"},
    {PRS_CTRL, 0, "CTRL"},
    {PRS_STATUS, 0, "STATUS"},
    {PRS_CUBE0_LO, 0, "CUBE0_LO"},
    {PRS_CUBE0_HI, 0, "CUBE0_HI"},
    {PRS_CUBE1_LO, 0, "CUBE1_LO"},
    {PRS_CUBE1_HI, 0, "CUBE1_HI"},
    {PRS_HALF_SIZE, 0, "HALF_SIZE"},
    {PRS_RING_LO, 0, "RING_LO"},
    {PRS_RING_HI, 0, "RING_HI"},
    {PRS_RING_SIZE, 64, "RING_SIZE"},
    {PRS_RING_HEAD, 0, "RING_HEAD"},
    {PRS_RING_TAIL, 0, "RING_TAIL"},
    {PRS_RING_THRESH, 0, "RING_THRESH"},
    {PRS_COMMIT_CRC, 0, "COMMIT_CRC"},
    {PRS_COMMIT_FRAME, 0, "COMMIT_FRAME"},
    {PRS_COMMIT_STATUS, 0, "COMMIT_STATUS"},
    {PRS_SLOT_STATE, 0, "SLOT_STATE"},
    {PRS_FRAME_COUNT, 0, "FRAME_COUNT"},
    {PRS_IRQ_STATUS, 0, "IRQ_STATUS"},
    {PRS_IRQ_ENABLE, 0, "IRQ_ENABLE"},
    {PRS_ERR_MINOR_COUNT, 0, "ERR_MINOR_COUNT"},
    {PRS_ERR_MAJOR_COUNT, 0, "ERR_MAJOR_COUNT"},
    {PRS_ERR_LAST_MINOR, 0, "ERR_LAST_MINOR"},
    {PRS_ERR_LAST_MAJOR, 0, "ERR_LAST_MAJOR"},
    {PRS_AXI_RD_CFG(0), 0x101, "AXI_RD_CFG0"},
    {PRS_AXI_RD_CFG(1), 0x101, "AXI_RD_CFG1"},
    {PRS_AXI_RD_CFG(2), 0x101, "AXI_RD_CFG2"},
    {PRS_AXI_RD_CFG(3), 0x101, "AXI_RD_CFG3"},
    {PRS_AXI_WR_CFG(0), 0x103, "AXI_WR_CFG0"},
    {PRS_AXI_WR_CFG(1), 0x101, "AXI_WR_CFG1"},
    {PRS_AXI_WR_CFG(2), 0x042, "AXI_WR_CFG2"},
    {PRS_AXI_CAPTURE, 0x0608, "AXI_CAPTURE"},
    {PRS_ECC_INJECT, 0, "ECC_INJECT"},
    {PRS_ECC_CORR_COUNT, 0, "ECC_CORR_COUNT"},
    {PRS_ECC_UNCORR_COUNT, 0, "ECC_UNCORR_COUNT"},
    {PRS_ECC_LAST, 0, "ECC_LAST"},
    {PRS_FRAMES_DONE, 0, "FRAMES_DONE"},
    {PRS_FRAMES_ABORTED, 0, "FRAMES_ABORTED"},
    {PRS_FRAMES_DROPPED, 0, "FRAMES_DROPPED"},
    {PRS_DET_DROPPED, 0, "DET_DROPPED"},
    {PRS_AXI_ERRORS, 0, "AXI_ERRORS"},
};

// read-write registers with the bits the specification defines
struct RegField {
  uint32_t addr;
  uint32_t mask;
  const char *name;
};

const RegField rw_table[] = {
    {PRS_CUBE0_LO, 0xFFFFF000u, "CUBE0_LO"},   {PRS_CUBE0_HI, 0xFFu, "CUBE0_HI"},
    {PRS_CUBE1_LO, 0xFFFFF000u, "CUBE1_LO"},   {PRS_CUBE1_HI, 0xFFu, "CUBE1_HI"},
    {PRS_HALF_SIZE, 0xFFFFF000u, "HALF_SIZE"}, {PRS_RING_LO, 0xFFFFFFE0u, "RING_LO"},
    {PRS_RING_HI, 0xFFu, "RING_HI"},           {PRS_RING_THRESH, 0x1FFFFFu, "RING_THRESH"},
    {PRS_COMMIT_CRC, 0xFFFFFFFFu, "COMMIT_CRC"}, {PRS_COMMIT_FRAME, 0x1FFFFu, "COMMIT_FRAME"},
    {PRS_IRQ_ENABLE, 0xFu, "IRQ_ENABLE"},
};

void apb_case(Bench &b) {
  Env &env = b.env;
  env.reset_all();

  // identity and reset values
  for (const RegReset &r : reset_table) b.check_reg(r.addr, r.value, std::string("reset value of ") + r.name);
  env.check(!env.top->irq_frame && !env.top->irq_ring && !env.top->irq_profile && !env.top->irq_error &&
                !env.top->err_minor && !env.top->err_major,
            "interrupts and error pair low after reset");
  env.check(env.top->m_axi_bready && env.top->m_axi_rready, "BREADY and RREADY high outside reset");
  env.check(!env.top->m_axi_awvalid && !env.top->m_axi_arvalid && !env.top->m_axi_wvalid, "no AXI request after reset");

  // read-write registers hold the defined bits
  const uint32_t patterns[] = {0xA5A5A5A5u, 0x5A5A5A5Au, 0xFFFFFFFFu};
  for (uint32_t pattern : patterns)
    for (const RegField &r : rw_table) {
      bool error = env.apb.write(r.addr, pattern & r.mask);
      env.check(!error, std::string(r.name) + " write " + hex(pattern & r.mask) + " without PSLVERR");
      b.check_reg(r.addr, pattern & r.mask, std::string(r.name) + " after write");
    }

  // byte strobes other than 1111 write the whole register
  env.apb.strobe = 0x1;
  env.apb.write(PRS_RING_THRESH, 0x12345);
  env.apb.strobe = 0xF;
  b.check_reg(PRS_RING_THRESH, 0x12345, "RING_THRESH after a write with PSTRB 0001");

  // ring size: legal values, illegal values and the pointer reset
  b.check_reg(PRS_RING_SIZE, 64, "RING_SIZE");
  const uint32_t legal[] = {128, 1u << 20, 64, 4096};
  for (uint32_t size : legal) {
    env.check(!env.apb.write(PRS_RING_SIZE, size), "RING_SIZE " + std::to_string(size) + " accepted");
    b.check_reg(PRS_RING_SIZE, size, "RING_SIZE after legal write");
  }
  const uint32_t illegal[] = {0, 1, 32, 63, 65, 96, 100, 4095, 1u << 21, 3u << 19, 0x80000040u, 0xFFFFFFFFu};
  for (uint32_t size : illegal) {
    env.check(env.apb.write(PRS_RING_SIZE, size), "RING_SIZE " + hex(size) + " gets PSLVERR");
    b.check_reg(PRS_RING_SIZE, 4096, "RING_SIZE unchanged after illegal " + hex(size));
  }
  env.check(env.apb.write(PRS_RING_TAIL, 0x80000005u), "RING_TAIL past the head gets PSLVERR");
  b.check_reg(PRS_RING_TAIL, 0, "RING_TAIL unchanged after a refused write");
  env.apb.write(PRS_RING_SIZE, 256);
  b.check_reg(PRS_RING_TAIL, 0, "RING_TAIL reset by a RING_SIZE write");
  b.check_reg(PRS_RING_HEAD, 0, "RING_HEAD after a RING_SIZE write");
  env.apb.write(PRS_RING_TAIL, 7);
  env.apb.write(PRS_RING_LO, 0x40000u);
  b.check_reg(PRS_RING_TAIL, 0, "RING_TAIL reset by a RING_LO write");
  env.apb.write(PRS_RING_TAIL, 9);
  env.apb.write(PRS_RING_HI, 0x12u);
  b.check_reg(PRS_RING_TAIL, 0, "RING_TAIL reset by a RING_HI write");

  // layout registers locked while enabled
  const RegField locked[] = {
      {PRS_CUBE0_LO, 0xFFFFF000u, "CUBE0_LO"}, {PRS_CUBE0_HI, 0xFFu, "CUBE0_HI"},   {PRS_CUBE1_LO, 0xFFFFF000u, "CUBE1_LO"},
      {PRS_CUBE1_HI, 0xFFu, "CUBE1_HI"},       {PRS_HALF_SIZE, 0xFFFFF000u, "HALF_SIZE"}, {PRS_RING_LO, 0xFFFFFFE0u, "RING_LO"},
      {PRS_RING_HI, 0xFFu, "RING_HI"},
  };
  for (const RegField &r : locked) env.apb.write(r.addr, 0x11111000u & r.mask);
  env.apb.write(PRS_RING_SIZE, 512);
  env.check(!env.apb.write(PRS_CTRL, PRS_CTRL_ENABLE), "CTRL.ENABLE set");
  b.check_reg(PRS_CTRL, 1, "CTRL after enable");
  env.check((b.reg(PRS_STATUS) & PRS_STATUS_ENABLED) != 0, "STATUS.enabled follows CTRL.ENABLE");
  for (const RegField &r : locked) {
    env.check(env.apb.write(r.addr, 0x22222000u & r.mask), std::string(r.name) + " write while enabled gets PSLVERR");
    b.check_reg(r.addr, 0x11111000u & r.mask, std::string(r.name) + " unchanged while enabled");
  }
  env.check(env.apb.write(PRS_RING_SIZE, 1024), "RING_SIZE legal write while enabled gets PSLVERR");
  b.check_reg(PRS_RING_SIZE, 512, "RING_SIZE unchanged while enabled");
  env.check(!env.apb.write(PRS_RING_THRESH, 3), "RING_THRESH writable while enabled");
  env.check(!env.apb.write(PRS_CTRL, 0), "CTRL.ENABLE cleared");
  env.check(!env.apb.write(PRS_RING_SIZE, 1024), "RING_SIZE writable again after ENABLE cleared");

  // unmapped addresses
  const uint32_t holes[] = {0x03C, 0x058, 0x05C, 0x068, 0x06C, 0x084, 0x088, 0x08C, 0x0D4, 0x0E0, 0x100, 0x400, 0x7FFC};
  for (uint32_t addr : holes) {
    uint32_t data = 0xDEAD;
    bool error = env.apb.read(addr, data);
    env.check(error && data == 0, "read of unmapped " + hex(addr) + " gets PSLVERR and 0 (seen " + hex(data) + ")");
    env.check(env.apb.write(addr, 0xFFFFFFFFu), "write of unmapped " + hex(addr) + " gets PSLVERR");
  }
  uint32_t id_after = 0;
  env.check(!env.apb.read(PRS_ID, id_after) && id_after == PRS_ID_VALUE, "ID read after unmapped accesses has no PSLVERR");

  // access in the first cycle after a core reset
  env.core_reset(true);
  env.run_core(12);
  env.core_reset(false);
  uint32_t id = 0;
  bool error = env.apb.read(PRS_ID, id);
  env.check(!error && id == PRS_ID_VALUE, "ID read starting in the first cycle after core reset (" + hex(id) + ", " +
                                              std::to_string(env.apb.last_wait) + " wait states)");
  env.core_reset(true);
  env.run_core(12);
  env.core_reset(false);
  error = env.apb.write(PRS_RING_THRESH, 0x155);
  env.check(!error, "RING_THRESH write starting in the first cycle after core reset, " + std::to_string(env.apb.last_wait) +
                        " wait states");
  b.check_reg(PRS_RING_THRESH, 0x155, "RING_THRESH holds the write made in the first cycle after core reset");
  b.check_reg(PRS_RING_SIZE, 64, "RING_SIZE back to its reset value after core reset");
  b.check_reg(PRS_CUBE0_LO, 0, "CUBE0_LO back to its reset value after core reset");
}

CaseRegistration apb_registration("apb", apb_case, Layout(), 400000);

}  // namespace

}  // namespace prs_tb

/* Register map as the software header gives it, read by the register testbench through DPI-C */
#include "../../../sw/utm_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

enum { GlobalRegs = 13, ClassRegs = 8, CounterRegs = 6 };

static const unsigned global_offset[GlobalRegs] = {
    UTM_ID_OFFSET,         UTM_STATUS_OFFSET,          UTM_COMMIT_OFFSET,
    UTM_ERROR_OFFSET,      UTM_IRQ_ENABLE_OFFSET,      UTM_HWM_CLEAR_OFFSET,
    UTM_PORT_CTRL_OFFSET,  UTM_PORT_RATE_OFFSET,       UTM_PORT_BURST_OFFSET,
    UTM_PAUSE_OFFSET,      UTM_TOTAL_OCCUPANCY_OFFSET, UTM_LENGTH_ERRORS_OFFSET,
    UTM_CLASS_MISMATCH_OFFSET};

static const unsigned global_reset[GlobalRegs] = {
    UTM_ID_RESET,         UTM_STATUS_RESET,          UTM_COMMIT_RESET,
    UTM_ERROR_RESET,      UTM_IRQ_ENABLE_RESET,      UTM_HWM_CLEAR_RESET,
    UTM_PORT_CTRL_RESET,  UTM_PORT_RATE_RESET,       UTM_PORT_BURST_RESET,
    UTM_PAUSE_RESET,      UTM_TOTAL_OCCUPANCY_RESET, UTM_LENGTH_ERRORS_RESET,
    UTM_CLASS_MISMATCH_RESET};

/* Field bits that read back what was written, zero where the register is not read-write */
static const unsigned global_write_mask[GlobalRegs] = {
    0u, 0u, 0u, 0u, UTM_IRQ_ENABLE_ENABLE_MASK, 0u,
    UTM_PORT_CTRL_SHAPED_MASK | UTM_PORT_CTRL_OVERHEAD_MASK | UTM_PORT_CTRL_LOOKAHEAD_MASK,
    UTM_PORT_RATE_RATE_MASK, UTM_PORT_BURST_BURST_MASK, 0u, 0u, 0u, 0u};

static const unsigned counter_offset[CounterRegs] = {
    UTM_ENQ_LO_OFFSET,  UTM_ENQ_HI_OFFSET,  UTM_DROP_LO_OFFSET,
    UTM_DROP_HI_OFFSET, UTM_PUSH_LO_OFFSET, UTM_PUSH_HI_OFFSET};

static unsigned class_offset(unsigned reg)
{
  static const unsigned offset[ClassRegs] = {
      UTM_CLASS_MODE_OFFSET,    UTM_CLASS_RESERVE_OFFSET, UTM_CLASS_HEADROOM_OFFSET,
      UTM_CLASS_XOFF_OFFSET,    UTM_CLASS_QUANTUM_OFFSET, UTM_CLASS_RATE_OFFSET,
      UTM_CLASS_BURST_OFFSET,   UTM_CLASS_OCCUPANCY_OFFSET};
  return offset[reg];
}

static unsigned class_reset(unsigned k, unsigned reg)
{
  switch (reg) {
    case 0: return UTM_CLASS_MODE_RESET(k);
    case 1: return UTM_CLASS_RESERVE_RESET(k);
    case 2: return UTM_CLASS_HEADROOM_RESET(k);
    case 3: return UTM_CLASS_XOFF_RESET(k);
    case 4: return UTM_CLASS_QUANTUM_RESET;
    case 5: return UTM_CLASS_RATE_RESET;
    case 6: return UTM_CLASS_BURST_RESET;
    default: return UTM_CLASS_OCCUPANCY_RESET;
  }
}

static unsigned class_write_mask(unsigned reg)
{
  switch (reg) {
    case 0:
      return UTM_CLASS_MODE_STRICT_MASK | UTM_CLASS_MODE_SHAPED_MASK |
             UTM_CLASS_MODE_PORT_EARLY_MASK | UTM_CLASS_MODE_LOSSLESS_MASK |
             UTM_CLASS_MODE_PUSHOUT_MASK | UTM_CLASS_MODE_ALPHA_MASK;
    case 1: return UTM_CLASS_RESERVE_RESERVE_MASK;
    case 2: return UTM_CLASS_HEADROOM_HEADROOM_MASK;
    case 3: return UTM_CLASS_XOFF_XOFF_MASK | UTM_CLASS_XOFF_XON_MASK;
    case 4: return UTM_CLASS_QUANTUM_QUANTUM_MASK;
    case 5: return UTM_CLASS_RATE_RATE_MASK;
    case 6: return UTM_CLASS_BURST_BURST_MASK;
    default: return 0u;
  }
}

/* Entries run over the global block, the class blocks, the queue words and the counters */
int utm_header_count(void)
{
  return (int)(GlobalRegs + ClassRegs * UTM_NUM_CLASSES + UTM_NUM_QUEUES +
               CounterRegs * UTM_NUM_QUEUES);
}

static int locate(int index, unsigned *block, unsigned *item, unsigned *reg)
{
  unsigned i = (unsigned)index;
  if (index < 0) return 0;
  if (i < GlobalRegs) {
    *block = 0; *item = 0; *reg = i;
    return 1;
  }
  i -= GlobalRegs;
  if (i < ClassRegs * UTM_NUM_CLASSES) {
    *block = 1; *item = i / ClassRegs; *reg = i % ClassRegs;
    return 1;
  }
  i -= ClassRegs * UTM_NUM_CLASSES;
  if (i < UTM_NUM_QUEUES) {
    *block = 2; *item = i; *reg = 0;
    return 1;
  }
  i -= UTM_NUM_QUEUES;
  if (i < CounterRegs * UTM_NUM_QUEUES) {
    *block = 3; *item = i / CounterRegs; *reg = i % CounterRegs;
    return 1;
  }
  return 0;
}

unsigned utm_header_offset(int index)
{
  unsigned block, item, reg;
  if (!locate(index, &block, &item, &reg)) return 0xFFFFFFFFu;
  switch (block) {
    case 0: return global_offset[reg];
    case 1: return UTM_CLASS(item) + class_offset(reg);
    case 2: return UTM_QUEUE_CFG(item);
    default: return UTM_QUEUE_COUNT(item) + counter_offset[reg];
  }
}

unsigned utm_header_reset(int index)
{
  unsigned block, item, reg;
  if (!locate(index, &block, &item, &reg)) return 0xFFFFFFFFu;
  switch (block) {
    case 0: return global_reset[reg];
    case 1: return class_reset(item, reg);
    case 2: return UTM_QUEUE_CFG_RESET(item);
    default: return UTM_COUNT_RESET;
  }
}

unsigned utm_header_write_mask(int index)
{
  unsigned block, item, reg;
  if (!locate(index, &block, &item, &reg)) return 0u;
  switch (block) {
    case 0: return global_write_mask[reg];
    case 1: return class_write_mask(reg);
    case 2: return UTM_QUEUE_CFG_QUANTUM_MASK | UTM_QUEUE_CFG_CLASS_MASK;
    default: return 0u;
  }
}

unsigned utm_header_size(int which)
{
  switch (which) {
    case 0: return UTM_NUM_CELLS;
    case 1: return UTM_NUM_QUEUES;
    default: return UTM_NUM_CLASSES;
  }
}

#ifdef __cplusplus
}
#endif

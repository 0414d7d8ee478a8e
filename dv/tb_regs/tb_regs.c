/* Values of mgb_regs.h for the register-header check, reached through DPI-C */
#include <stddef.h>
#include <stdint.h>

#include "mgb_regs.h"

typedef struct {
  const char *name;
  long long value;
} entry_t;

#define MGB_ENTRY(name) {#name, (long long)(name)},

/* Every object-like macro of the header, listed by the build, plus the
   function-like macros at sample arguments */
static const entry_t entries[] = {
#include "mgb_regs_table.inc"
    {"MGB_REG_STAGE_CFG(7)", MGB_REG_STAGE_CFG(7)},
    {"MGB_REG_RING(2,MGB_RING_SEQUENCE)", MGB_REG_RING(2, MGB_RING_SEQUENCE)},
    {"MGB_REG_RING(3,MGB_RING_DROPS)", MGB_REG_RING(3, MGB_RING_DROPS)},
    {"MGB_REG_SIGNAL(7,MGB_SIGNAL_LFSR2_RELOAD)", MGB_REG_SIGNAL(7, MGB_SIGNAL_LFSR2_RELOAD)},
    {"MGB_REG_CHAN_STATUS(63)", MGB_REG_CHAN_STATUS(63)},
    {"MGB_REG_PROFILE(7,7)", MGB_REG_PROFILE(7, 7)},
    {"MGB_REG_CODE_MEM(4095)", MGB_REG_CODE_MEM(4095)},
    {"MGB_REG_ACQ_RESULT_PEAK_VALUE(3)", MGB_REG_ACQ_RESULT_PEAK_VALUE(3)},
    {"MGB_REG_ACQ_RESULT_PEAK_CELL(3)", MGB_REG_ACQ_RESULT_PEAK_CELL(3)},
    {"MGB_CFG_TAP_OFFSET_SHIFT_OF(4)", MGB_CFG_TAP_OFFSET_SHIFT_OF(4)},
    {"MGB_FIELD(0x0123456789ABCDEF,MGB_HDR_FLAGS)", MGB_FIELD(0x0123456789ABCDEFull, MGB_HDR_FLAGS)},
    {"sizeof(mgb_record_t)", (long long)sizeof(mgb_record_t)},
};

/* Verilator builds this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

int mgb_regs_count(void) { return (int)(sizeof(entries) / sizeof(entries[0])); }

const char *mgb_regs_name(int i) { return entries[i].name; }

long long mgb_regs_value(int i) { return entries[i].value; }

int mgb_regs_ring(int r, int reg) { return (int)MGB_REG_RING(r, reg); }

int mgb_regs_signal(int e, int reg) { return (int)MGB_REG_SIGNAL(e, reg); }

int mgb_regs_chan_status(int c) { return (int)MGB_REG_CHAN_STATUS(c); }

int mgb_regs_stage_cfg(int k) { return (int)MGB_REG_STAGE_CFG(k); }

int mgb_regs_code_mem(int w) { return (int)MGB_REG_CODE_MEM(w); }

int mgb_regs_profile(int p, int k) { return (int)MGB_REG_PROFILE(p, k); }

int mgb_regs_acq_peak_value(int p) { return (int)MGB_REG_ACQ_RESULT_PEAK_VALUE(p); }

int mgb_regs_acq_peak_cell(int p) { return (int)MGB_REG_ACQ_RESULT_PEAK_CELL(p); }

#ifdef __cplusplus
}
#endif

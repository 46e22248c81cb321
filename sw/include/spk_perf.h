/* Spantik-PRF event counter registers */

#ifndef SPK_PERF_H
#define SPK_PERF_H

/* Register numbers on the counter port (not byte addresses); every register is 64 bits */
#define SPK_PERF_CTRL            0x00u
#define SPK_PERF_CYCLES          0x10u
#define SPK_PERF_UOPS_RENAMED    0x11u
#define SPK_PERF_UOPS_RETIRED    0x12u
#define SPK_PERF_BANK_CONFLICT   0x13u
#define SPK_PERF_DST_WRITES      0x14u
#define SPK_PERF_FILTERED_WRITES 0x15u
#define SPK_PERF_STALL_RN2_HELD  0x16u
#define SPK_PERF_STALL_ROB       0x17u
#define SPK_PERF_STALL_PREG      0x18u
#define SPK_PERF_STALL_CKPT      0x19u
#define SPK_PERF_MISPREDICT      0x1Au
#define SPK_PERF_REPLAY          0x1Bu
#define SPK_PERF_EXCEPTION       0x1Cu
#define SPK_PERF_TRAP            0x1Du
#define SPK_PERF_INTERRUPT       0x1Eu
#define SPK_PERF_SERIAL          0x1Fu
#define SPK_PERF_LOAD_CANCEL     0x20u
#define SPK_PERF_PRECISE_CYCLES  0x21u
#define SPK_PERF_STALL_LSQ       0x22u
#define SPK_PERF_STALL_SERIAL    0x23u
#define SPK_PERF_ELIM_CONST      0x24u
#define SPK_PERF_ELIM_MOVE       0x25u
#define SPK_PERF_MOVE_EXEC       0x26u

/* Counter range */
#define SPK_PERF_FIRST_COUNTER   SPK_PERF_CYCLES
#define SPK_PERF_NUM_COUNTERS    23u
#define SPK_PERF_COUNTER_BITS    64u

/* CTRL fields */
#define SPK_PERF_CTRL_FREEZE     (1ull << 0)
#define SPK_PERF_CTRL_CLEAR      (1ull << 1)

/* Read latency of the port in cycles */
#define SPK_PERF_READ_LATENCY    2u

#endif /* SPK_PERF_H */

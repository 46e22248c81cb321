# Zero idioms and constant registers
#
# Makes every integer and FP constant that decode marks, in compressed and
# 32-bit forms, and reads each one in the same decode group, in the next
# group and near the end. Moves and look-alikes that decode
# must not mark sit beside them. FP readers check the NaN-boxing of the
# single-precision constant. A loop over a table takes data-dependent
# branches with constants on both paths and behind them. Every result goes
# to a buffer, which is compared at the end with a table written by hand.
# The program exits with code 0 when every word matches.
#
# cosim-min-retired: 1100
# cosim-min-constants: 60
# cosim-min-constant-reads: 60

        .equ    S1, 0x123456789abcdef1
        .equ    LOOPS, 24
        .equ    SYS_EXIT, 93

        # Read an integer register in the same group, in the next group and by a store
        .macro  int_readers r
        add     t1, \r, s1
        sd      t1, 0(s0)
        addi    t2, s1, 3
        addi    t3, s1, 5
        addi    t4, s1, 7
        addi    t5, s1, 9
        sub     t1, s1, \r
        sd      t1, 8(s0)
        sd      \r, 16(s0)
        addi    s0, s0, 24
        .endm

        .macro  int_expect c
        .dword  S1 + (\c), S1 - (\c), \c
        .endm

        .text
        .globl  _start
_start:
        la      s0, buffer
        la      t0, values
        ld      s1, 0(t0)
        fld     fs1, 8(t0)
        flw     fs2, 16(t0)
        addi    a0, s1, 1
        addi    a1, s1, 2
        addi    a2, s1, 3
        addi    t6, s1, 4

        # Integer constants in compressed forms where they exist
        xor     a0, a0, a0
        int_readers a0
        sub     a1, a1, a1
        int_readers a1
        subw    a2, a2, a2
        int_readers a2
        li      a3, 0
        int_readers a3
        ori     a4, zero, 0
        int_readers a4
        li      a5, 1
        int_readers a5
        li      a6, -1
        int_readers a6
        addiw   a7, zero, 0
        int_readers a7
        addiw   s3, zero, 1
        int_readers s3
        addiw   s4, zero, -1
        int_readers s4
        add     s5, zero, zero
        int_readers s5
        or      s6, zero, zero
        int_readers s6
        addw    s7, zero, zero
        int_readers s7

        # 32-bit forms of the compressed ones
        .option push
        .option norvc
        addi    s8, zero, 1
        int_readers s8
        addi    s9, zero, -1
        int_readers s9
        addi    s10, zero, 0
        int_readers s10
        xor     t6, t6, t6
        int_readers t6
        sub     t6, s1, s1
        int_readers t6
        subw    t6, s1, s1
        int_readers t6
        .option pop

        # FP constants and their readers
        fmv.d.x fa0, zero
        fadd.d  ft0, fs1, fa0
        fmv.x.d t1, fa0
        fmv.w.x fa1, zero
        fmv.x.d t2, fa1
        fmv.x.w t3, fa1
        sd      t1, 0(s0)
        sd      t2, 8(s0)
        sd      t3, 16(s0)
        fmv.x.d t1, ft0
        fadd.s  ft1, fs2, fa1
        fmv.x.d t2, ft1
        fadd.s  ft2, fs2, fa0
        fmv.x.d t3, ft2
        sd      t1, 24(s0)
        sd      t2, 32(s0)
        sd      t3, 40(s0)
        fsgnj.d ft3, fa1, fa1
        fmv.x.d t1, ft3
        fsgnj.d ft4, fs1, fa0
        fmv.x.d t2, ft4
        fsgnj.s ft5, fa1, fa1
        fmv.x.d t3, ft5
        sd      t1, 48(s0)
        sd      t2, 56(s0)
        sd      t3, 64(s0)
        fsd     fa0, 72(s0)
        fsd     fa1, 80(s0)
        fsw     fa1, 88(s0)
        fsw     fa0, 92(s0)
        fld     ft6, 80(s0)
        fmv.x.d t1, ft6
        sd      t1, 96(s0)
        addi    s0, s0, 104

        # Moves, and look-alikes that decode does not mark
        mv      t1, s1
        .option push
        .option norvc
        addi    t2, s1, 0
        add     t3, s1, zero
        or      t4, zero, s1
        xor     t5, s1, zero
        addw    t6, s1, zero
        .option pop
        sd      t1, 0(s0)
        sd      t2, 8(s0)
        sd      t3, 16(s0)
        sd      t4, 24(s0)
        sd      t5, 32(s0)
        sd      t6, 40(s0)
        fmv.d   ft1, fs1
        fmv.s   ft2, fs2
        fcvt.d.l ft3, zero
        fmv.x.d t1, ft1
        fmv.x.d t2, ft2
        fmv.x.d t3, ft3
        sd      t1, 48(s0)
        sd      t2, 56(s0)
        sd      t3, 64(s0)
        addi    s0, s0, 72

        # Data-dependent branches with constants on both paths and right behind them
        la      t0, table
        li      t6, LOOPS
        li      t5, 0
        li      t3, 0
loop:
        ld      t1, 0(t0)
        beqz    t1, 1f
        li      t2, 1
        sub     t3, t3, t3
        add     t5, t5, t2
        j       2f
1:
        li      t2, -1
        fmv.w.x ft6, zero
        fmv.x.w t3, ft6
        add     t5, t5, t2
2:
        xor     t4, t4, t4
        bnez    t4, fail
        add     t5, t5, t3
        addi    t0, t0, 8
        addi    t6, t6, -1
        bnez    t6, loop
        sd      t5, 0(s0)
        addi    s0, s0, 8

        # Read the long-lived constants again
        sd      a0, 0(s0)
        sd      a1, 8(s0)
        sd      a2, 16(s0)
        sd      a3, 24(s0)
        sd      a4, 32(s0)
        sd      a5, 40(s0)
        sd      a6, 48(s0)
        sd      a7, 56(s0)
        sd      s3, 64(s0)
        sd      s4, 72(s0)
        sd      s5, 80(s0)
        sd      s6, 88(s0)
        sd      s7, 96(s0)
        sd      s8, 104(s0)
        sd      s9, 112(s0)
        sd      s10, 120(s0)
        fmv.x.d t1, fa0
        fmv.x.d t2, fa1
        sd      t1, 128(s0)
        sd      t2, 136(s0)
        addi    s0, s0, 144

        # Compare the buffer with the expected table
        la      t0, buffer
        la      t1, expect
        la      t2, expect_end
        li      s11, 0
3:
        ld      t3, 0(t0)
        ld      t4, 0(t1)
        beq     t3, t4, 4f
        addi    s11, s11, 1
4:
        addi    t0, t0, 8
        addi    t1, t1, 8
        bltu    t1, t2, 3b
        la      t1, buffer
        sub     t1, s0, t1
        la      t2, expect
        la      t3, expect_end
        sub     t2, t3, t2
        beq     t1, t2, 5f
        addi    s11, s11, 1
5:
        snez    a0, s11
        li      a7, SYS_EXIT
        ecall

fail:
        li      a0, 1
        li      a7, SYS_EXIT
        ecall

        .data
        .balign 8
values:
        .dword  S1
        .double 2.5
        .float  1.5
        .float  0.0

        # Zeros and non-zeros in no pattern, for the branches of the loop
table:
        .dword  4, 0, 0, 9, 1, 0, 7, 7, 0, 0, 0, 3
        .dword  0, 5, 0, 0, 6, 2, 0, 8, 8, 0, 0, 0

expect:
        int_expect 0
        int_expect 0
        int_expect 0
        int_expect 0
        int_expect 0
        int_expect 1
        int_expect -1
        int_expect 0
        int_expect 1
        int_expect -1
        int_expect 0
        int_expect 0
        int_expect 0
        int_expect 1
        int_expect -1
        int_expect 0
        int_expect 0
        int_expect 0
        int_expect 0

        # FP constants and their readers
        .dword  0, 0xffffffff00000000, 0
        .dword  0x4004000000000000, 0xffffffff3fc00000, 0xffffffff7fc00000
        .dword  0xffffffff00000000, 0x4004000000000000, 0xffffffff00000000
        .dword  0, 0xffffffff00000000, 0, 0xffffffff00000000

        # Moves and look-alikes
        .dword  S1, S1, S1, S1, S1, 0xffffffff9abcdef1
        .dword  0x4004000000000000, 0xffffffff3fc00000, 0

        # Loop sum: 11 non-zeros and 13 zeros
        .dword  11 - 13

        # Long-lived constants
        .dword  0, 0, 0, 0, 0, 1, -1, 0, 1, -1, 0, 0, 0, 1, -1, 0
        .dword  0, 0xffffffff00000000
expect_end:

        .balign 8
buffer:
        .space  1024

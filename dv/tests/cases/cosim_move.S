# Eliminated moves
#
# Copies registers of both files in chains, in one decode group and across
# groups, and overwrites the source and the destination of a move in either
# order, next to the move and behind a divide that holds retire. Every name
# of a shared register is read after its other names are gone, while loops
# allocate the other registers again. Moves sit on both paths of
# data-dependent branches and behind loads that the testbench replays, some
# of them in precise mode. The commit log checks every operand, so the
# program keeps its results only in memory and exits with code 0.
#
# cosim-min-retired: 1400
# cosim-min-moves: 150
# cosim-min-move-reads: 150
# cosim-replay-pm: 250
# cosim-precise-pct: 60

        .equ    LOOPS, 40
        .equ    TABLE, 24
        .equ    SYS_EXIT, 93

        .text
        .globl  _start
_start:
        la      s0, buffer
        la      t0, values
        ld      s1, 0(t0)
        ld      s2, 8(t0)
        fld     fs1, 16(t0)
        fld     fs2, 24(t0)
        li      s3, 7

        # Chains in one group, compressed and 32-bit
        mv      a1, s1
        mv      a2, a1
        mv      a3, a2
        mv      a4, a3
        add     a5, a4, s3
        sd      a1, 0(s0)
        sd      a2, 8(s0)
        sd      a3, 16(s0)
        sd      a4, 24(s0)
        sd      a5, 32(s0)
        .option push
        .option norvc
        addi    a1, s2, 0
        add     a2, zero, a1
        or      a3, a2, zero
        or      a4, zero, a3
        .option pop
        sub     a5, a4, a1
        sd      a5, 40(s0)
        addi    s0, s0, 48

        # Chain across groups
        mv      a6, s2
        addi    t1, s3, 1
        addi    t2, s3, 2
        addi    t3, s3, 3
        addi    t4, s3, 4
        addi    t5, s3, 5
        addi    t6, s3, 6
        mv      a7, a6
        addi    t1, t1, 1
        addi    t2, t2, 2
        addi    t3, t3, 3
        addi    t4, t4, 4
        addi    t5, t5, 5
        addi    t6, t6, 6
        mv      s4, a7
        sd      s4, 0(s0)
        sd      a7, 8(s0)
        sd      a6, 16(s0)
        addi    s0, s0, 24

        # Overwrite the source, then the destination, next to the move
        mv      t1, s1
        addi    s1, s1, 3
        addi    t1, t1, 5
        sd      s1, 0(s0)
        sd      t1, 8(s0)

        # Overwrite the destination, then the source
        mv      t2, s2
        li      t2, 11
        add     s2, s2, t2
        sd      s2, 16(s0)
        sd      t2, 24(s0)

        # Overwrite both names without reading either
        mv      t3, s1
        li      s1, 13
        li      t3, 17
        sd      s1, 32(s0)
        sd      t3, 40(s0)
        addi    s0, s0, 48

        # Same overwrites with a divide between them, so they retire in different cycles
        la      t0, values
        ld      s1, 0(t0)
        ld      s2, 8(t0)
        mv      t1, s1
        div     t4, s2, s3
        addi    s1, s1, 9
        div     t5, t4, s3
        sd      t1, 0(s0)
        mv      t2, s2
        div     t4, s1, s3
        li      t2, 19
        div     t5, t4, s3
        addi    s2, s2, 1
        sd      s2, 8(s0)
        sd      t2, 16(s0)
        sd      t5, 24(s0)
        addi    s0, s0, 32

        # Keep one name of a shared register while the loop reuses every other register
        mv      s5, s2
        mv      s6, s5
        li      s2, 23
        li      s5, 29
        li      t6, LOOPS
1:
        addi    t1, t6, 1
        addi    t2, t1, 2
        mv      t3, t2
        addi    t2, t3, 3
        mv      t4, t2
        xor     t5, t4, t3
        add     s7, t5, t1
        addi    t6, t6, -1
        bnez    t6, 1b
        sd      s6, 0(s0)
        sd      s7, 8(s0)
        addi    s0, s0, 16

        # FP moves: a chain, overwrites in both orders, and readers of each name
        fmv.d   ft1, fs1
        fmv.d   ft2, ft1
        fmv.d   ft3, ft2
        fadd.d  ft4, ft3, fs2
        fsd     ft1, 0(s0)
        fsd     ft2, 8(s0)
        fsd     ft3, 16(s0)
        fsd     ft4, 24(s0)
        fmv.d   ft5, fs2
        fadd.d  fs2, fs2, fs1
        fmul.d  ft5, ft5, fs1
        fsd     fs2, 32(s0)
        fsd     ft5, 40(s0)
        fmv.d   ft6, fs1
        fsub.d  ft6, fs1, fs1
        fadd.d  fs1, fs1, fs1
        fsd     ft6, 48(s0)
        fsd     fs1, 56(s0)
        fmv.d   ft7, ft4
        fsgnj.d ft8, ft7, ft7
        fmv.x.d t1, ft8
        fmv.d.x ft4, t1
        fsd     ft7, 64(s0)
        fsd     ft4, 72(s0)
        addi    s0, s0, 80

        # Moves on both paths of data-dependent branches and right behind them
        la      t0, table
        li      t6, TABLE
        li      s8, 0
        li      s9, 0
2:
        ld      t1, 0(t0)
        mv      t2, t1
        beqz    t2, 3f
        mv      s9, s8
        mv      t3, t2
        add     s8, s8, t3
        fmv.d   ft1, fs1
        j       4f
3:
        mv      t3, s9
        mv      s9, t3
        addi    s8, s8, 1
        fmv.d   ft1, fs2
4:
        mv      t4, s8
        fadd.d  ft2, ft1, ft1
        add     s9, s9, t4
        addi    t0, t0, 8
        addi    t6, t6, -1
        bnez    t6, 2b
        sd      s8, 0(s0)
        sd      s9, 8(s0)
        fsd     ft2, 16(s0)
        addi    s0, s0, 24

        # Stores and loads of one slot with moves of each loaded value, for replays
        la      t0, scratch
        li      t6, LOOPS
        li      s10, 0
5:
        sd      t6, 0(t0)
        ld      t1, 0(t0)
        mv      t2, t1
        mv      t3, t2
        add     s10, s10, t3
        sd      s10, 8(t0)
        ld      t4, 8(t0)
        mv      t5, t4
        li      t4, 31
        add     s10, t5, t4
        fsd     fs1, 16(t0)
        fld     ft3, 16(t0)
        fmv.d   ft4, ft3
        fadd.d  fs1, ft4, ft3
        addi    t6, t6, -1
        bnez    t6, 5b
        sd      s10, 0(s0)
        fsd     fs1, 8(s0)
        addi    s0, s0, 16

        # Read the names kept since the start
        sd      a1, 0(s0)
        sd      a2, 8(s0)
        sd      a3, 16(s0)
        sd      a4, 24(s0)
        sd      a6, 32(s0)
        sd      a7, 40(s0)
        sd      s4, 48(s0)
        sd      s6, 56(s0)
        fsd     ft1, 64(s0)
        fsd     ft2, 72(s0)
        fsd     ft3, 80(s0)

        li      a0, 0
        li      a7, SYS_EXIT
        ecall

        .data
        .balign 8
values:
        .dword  0x123456789abcdef1
        .dword  0x0fedcba987654321
        .double 2.5
        .double -0.75

        # Zeros and non-zeros in no pattern, for the branches of the loop
table:
        .dword  4, 0, 0, 9, 1, 0, 7, 7, 0, 0, 0, 3
        .dword  0, 5, 0, 0, 6, 2, 0, 8, 8, 0, 0, 0

scratch:
        .space  32

        .balign 8
buffer:
        .space  1024

# Binary search over a sorted table
#
# Fills a table of 32 squares, looks up 24 keys (half of them present) with
# a binary search, checks every answer with a linear scan, and folds the
# found indices into a double-precision score. The program exits with code 0
# when every answer was right. It reads no register before writing it.
#
# cosim-min-retired: 4000

        .equ    TABLE_LEN, 32
        .equ    KEYS, 24
        .equ    SYS_EXIT, 93

        .text
        .globl  _start
_start:
        la      sp, stack_top
        la      s0, table
        li      s1, TABLE_LEN
        li      s2, 0                   # wrong answers
        li      s3, 0                   # hits
        fcvt.d.l fs0, zero              # score
        nop

        # Fill table[i] = 3 i^2 + 7
        li      t0, 0
fill:
        mul     t1, t0, t0
        slli    t2, t1, 1
        add     t1, t1, t2
        addi    t1, t1, 7
        slli    t3, t0, 3
        add     t3, s0, t3
        sd      t1, 0(t3)
        addi    t0, t0, 1
        blt     t0, s1, fill

        # Look up each key, alternately one in the table and one between entries
        li      s4, 0
lookup:
        li      t0, 13
        mul     t1, s4, t0
        remu    t1, t1, s1
        slli    t1, t1, 3
        add     t1, s0, t1
        ld      s5, 0(t1)
        andi    t2, s4, 1
        add     s5, s5, t2
        mv      a0, s0
        mv      a1, s1
        mv      a2, s5
        call    bsearch
        mv      s6, a0
        mv      a0, s0
        mv      a1, s1
        mv      a2, s5
        call    scan
        beq     a0, s6, agree
        addi    s2, s2, 1
agree:
        bltz    s6, next
        addi    s3, s3, 1
        mv      a0, s6
        mv      a1, s5
        call    score
        fadd.d  fs0, fs0, fa0
next:
        addi    s4, s4, 1
        li      t0, KEYS
        blt     s4, t0, lookup

        # Check the hit count and fold the score into a word
        li      t0, KEYS / 2
        beq     s3, t0, hits_ok
        addi    s2, s2, 1
hits_ok:
        la      t1, result
        amoadd.w zero, s3, (t1)
        fcvt.l.d t2, fs0, rtz
        sd      t2, 8(t1)
        fmv.x.d t3, fs0
        sd      t3, 16(t1)
        fcvt.d.l ft0, zero
        fdiv.d  ft1, fs0, ft0           # raises divide by zero
        csrr    t4, fflags
        sd      t4, 24(t1)
        fence
        mv      a0, s2
        li      a7, SYS_EXIT
        ecall

# a0 = index of key a2 in sorted table a0[a1], or -1
bsearch:
        li      t0, 0
        addi    t1, a1, -1
1:
        bgt     t0, t1, 3f
        add     t2, t0, t1
        srai    t2, t2, 1
        slli    t3, t2, 3
        add     t3, a0, t3
        ld      t4, 0(t3)
        beq     t4, a2, 4f
        blt     t4, a2, 2f
        addi    t1, t2, -1
        j       1b
2:
        addi    t0, t2, 1
        j       1b
3:
        li      a0, -1
        ret
4:
        mv      a0, t2
        ret

# a0 = first index of key a2 in a0[a1] by a linear scan, or -1
scan:
        mv      t0, a0
        li      t1, 0
1:
        bge     t1, a1, 3f
        ld      t2, 0(t0)
        beq     t2, a2, 2f
        bgt     t2, a2, 3f
        addi    t0, t0, 8
        addi    t1, t1, 1
        j       1b
2:
        mv      a0, t1
        ret
3:
        li      a0, -1
        ret

# fa0 = sqrt(key) / (index + 1) + index * 0.5, with a trip through memory
score:
        addi    sp, sp, -32
        sd      ra, 24(sp)
        sd      s0, 16(sp)
        mv      s0, sp
        fcvt.d.l fa1, a1
        fsqrt.d fa1, fa1
        addi    t0, a0, 1
        fcvt.d.l fa2, t0
        fdiv.d  fa1, fa1, fa2
        fcvt.d.l fa3, a0
        la      t1, half
        fld     fa4, 0(t1)
        fmadd.d fa0, fa3, fa4, fa1
        fsd     fa0, 0(s0)
        fld     fa5, 0(s0)
        fcvt.s.d fa6, fa5
        fsw     fa6, 8(s0)
        flw     fa7, 8(s0)
        flt.d   t2, fa5, fa1
        fclass.d t3, fa0
        ld      s0, 16(sp)
        ld      ra, 24(sp)
        addi    sp, sp, 32
        ret

        .data
        .balign 8
half:   .double 0.5
result: .dword  0, 0, 0, 0
table:  .space  TABLE_LEN * 8
        .balign 16
        .space  1024
stack_top:

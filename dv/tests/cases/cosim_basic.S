# Commit log conversion case
#
# A few instructions of each kind. The expected commit log beside this file
# was worked out from the ISA semantics, with the encodings taken from the
# assembler listing.

        .text
        .globl  _start
_start:
        lui     t0, 0x20
        li      a0, -5
        addi    a1, a0, 12
        addi    a1, a1, 1
        mul     a2, a0, a1
        div     a3, a2, a1
        sd      a2, 0(t0)
        lw      a4, 0(t0)
        lbu     a5, 1(t0)
        sw      a5, 8(t0)
        mv      s1, t0
        ld      s0, 8(s1)
        fcvt.d.l fa0, a1
        li      t1, 3
        fcvt.d.l fa1, t1
        fdiv.d  fa2, fa0, fa1
        fadd.d  fa3, fa2, fa2
        fsd     fa3, 16(t0)
        fld     fa4, 16(t0)
        feq.d   a6, fa3, fa4
        flt.d   a7, fa3, fa2
        fmv.x.d t2, fa1
        fcvt.s.d fs1, fa2
        fsw     fs1, 24(t0)
        fcvt.d.l ft0, zero
        fdiv.d  fa5, fa0, ft0
        beq     a6, zero, done
        jal     ra, func
        bne     a6, zero, done
        addi    t3, zero, 1
done:
        li      a0, 0
        li      a7, 93
        ecall

func:
        li      t4, 42
        ret

        .data
buf:    .dword  0, 0, 0, 0

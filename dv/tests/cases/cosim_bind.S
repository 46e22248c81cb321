# Branch-dense code behind a held retire
#
# Each round starts with a chain of dependent divides, which holds retire,
# and then runs 48 conditional branches that are not taken, each behind an
# add. Rename runs out of checkpoint slots after 32 of them, so the later
# branches are bound to a checkpoint before them, and a mispredict of one of
# those restarts at that checkpoint. The program exits with code 0 when the
# count and the quotient are right.
#
# cosim-min-retired: 600
# cosim-min-bound-restores: 1

        .equ    ROUNDS, 6
        .equ    BRANCHES, 48
        .equ    SYS_EXIT, 93

        .text
        .globl  _start
_start:
        li      s0, 3
        li      s1, -1
        li      s2, 0                   # adds
        li      s3, 0                   # rounds
        li      s4, ROUNDS
round:
        divu    s1, s1, s0
        divu    s1, s1, s0
        divu    s1, s1, s0
        divu    s1, s1, s0
        divu    s1, s1, s0
        divu    s1, s1, s0
        .rept   BRANCHES
        addi    s2, s2, 1
        beq     s2, zero, fail
        .endr
        addi    s3, s3, 1
        blt     s3, s4, round

        # Check the add count, and the quotient against its own division
        li      t1, ROUNDS * BRANCHES
        sub     a0, s2, t1
        li      t2, -1
        li      t3, 150094635296999121  # 3 to the 36th
        divu    t2, t2, t3
        sub     t2, t2, s1
        or      a0, a0, t2
        snez    a0, a0
        li      a7, SYS_EXIT
        ecall

fail:
        li      a0, 1
        li      a7, SYS_EXIT
        ecall

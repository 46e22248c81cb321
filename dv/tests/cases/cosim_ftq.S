# Fetch-target queue fill
#
# Each round starts with a chain of dependent divides, which holds retire,
# and then runs 90 jumps and 10 taken branches, each over one instruction.
# Every one opens a new fetch-target queue entry, and the jumps take no
# checkpoint, so decode runs out of entries behind the divides and must hold
# fetch. The program exits with code 0 when the round count and the quotient
# are right.
#
# cosim-min-retired: 600
# cosim-min-fetch-hold: 1

        .equ    ROUNDS, 6
        .equ    SYS_EXIT, 93

        .text
        .globl  _start
_start:
        li      s0, 3
        li      s1, -1
        li      s3, 0                   # rounds
        li      s4, ROUNDS
round:
        divu    s1, s1, s0
        divu    s1, s1, s0
        divu    s1, s1, s0
        divu    s1, s1, s0
        divu    s1, s1, s0
        divu    s1, s1, s0
        .option push
        .option norvc
        .rept   10
        .rept   9
        j       .+8
        nop
        .endr
        beq     s0, s0, .+8
        nop
        .endr
        .option pop
        addi    s3, s3, 1
        blt     s3, s4, round

        # Check the round count, and the quotient against its own division
        li      t1, ROUNDS
        sub     a0, s3, t1
        li      t2, -1
        li      t3, 150094635296999121  # 3 to the 36th
        divu    t2, t2, t3
        sub     t2, t2, s1
        or      a0, a0, t2
        snez    a0, a0
        li      a7, SYS_EXIT
        ecall

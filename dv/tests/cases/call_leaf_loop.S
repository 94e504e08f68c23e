# Back-to-back call and return blocks: tight loops around one-block leaves

    .equ ROUNDS, 5
    .equ ITERATIONS, 400
    .equ NESTED, 100

    .text
    .globl main
main:
    li s1, ROUNDS
    li a1, 0

    # Every round runs the same code, so the first round warms every table up
round:
    li a0, ITERATIONS

    # Caller block ends in the call, the leaf is one block ending in its return
    .balign 32
loop:
    addi a0, a0, -1
    call leaf_one
    addi a1, a1, 3
    call leaf_two
    bnez a0, loop

    # Nested pair: a call whose callee calls a leaf and returns right after it
    li a0, NESTED
nested:
    addi a0, a0, -1
    call middle
    bnez a0, nested

    addi s1, s1, -1
    bnez s1, round

    # Leave without a return of main, whose only execution would be a cold miss
    la t0, result_sink
    sd a1, 0(t0)
    li a0, 0
    j program_exit

    .balign 32
leaf_one:
    addi a1, a1, 1
    ret

    .balign 32
leaf_two:
    xori a1, a1, 5
    ret

    .balign 32
middle:
    mv t1, ra
    call leaf_one
    mv ra, t1
    ret

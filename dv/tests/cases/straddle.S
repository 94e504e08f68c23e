# Four-byte jumps straddling a 32-byte fetch window

    .equ ITERATIONS, 300
    .equ LAST_HALFWORD, 30

    # Stop the build when an instruction does not start in the last halfword
    .macro check_straddle window, instruction
    .if (\instruction - \window) != LAST_HALFWORD
    .error "instruction does not start in the last halfword of its window"
    .endif
    .endm

    .text
    .globl main
main:
    addi sp, sp, -16
    sd ra, 8(sp)
    sd s0, 0(sp)
    li a0, ITERATIONS
    li a1, 0
    la s0, straddle_leaf
    la a6, indirect_landing

    # Indirect call
    .balign 32
call_window:
    c.addi a0, -1
    c.mv a5, s0
    .rept 13
    c.nop
    .endr
    .option push
    .option norvc
straddle_call:
    jalr ra, 0(a5)
    .option pop
    check_straddle call_window, straddle_call

    # Indirect jump that is neither call nor return
    .balign 32
jump_window:
    c.addi a1, 3
    .rept 14
    c.nop
    .endr
    .option push
    .option norvc
straddle_jump:
    jalr zero, 0(a6)
    .option pop
    check_straddle jump_window, straddle_jump

    .balign 32
indirect_landing:
    c.addi a1, 1
    .rept 14
    c.nop
    .endr
    .option push
    .option norvc
straddle_branch:
    bnez a0, call_window
    .option pop
    check_straddle indirect_landing, straddle_branch

    la t0, result_sink
    sd a1, 0(t0)
    li a0, 0
    ld s0, 0(sp)
    ld ra, 8(sp)
    addi sp, sp, 16
    ret

    # Leaf whose return straddles
    .balign 32
straddle_leaf:
    c.addi a1, 5
    .rept 14
    c.nop
    .endr
    .option push
    .option norvc
straddle_return:
    jalr zero, 0(ra)
    .option pop
    check_straddle straddle_leaf, straddle_return

# Compressed indirect call and return in the last halfword of a window, 4-byte jalr across its end

    .equ ITERATIONS, 300
    .equ LAST_HALFWORD, 30
    .equ STRADDLE_HALFWORD, 30

    # Stop the build when an instruction is not where the case needs it
    .macro check_offset window, instruction, offset
    .if (\instruction - \window) != \offset
    .error "instruction is not at its offset in the window"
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
    la s0, rvc_leaf
    la a6, wide_leaf

    # c.jalr in the last halfword: an indirect call that is the window's last instruction
    .balign 32
rvc_call_window:
    c.addi a0, -1
    c.mv a5, s0
    .rept 13
    c.nop
    .endr
rvc_call:
    c.jalr a5
    check_offset rvc_call_window, rvc_call, LAST_HALFWORD

    # Return point at slot 0 of the next window, then a 4-byte indirect call across the window end
    c.addi a1, 2
    .rept 14
    c.nop
    .endr
    .option push
    .option norvc
wide_call:
    jalr ra, 0(a6)
    .option pop
    check_offset (rvc_call_window+32), wide_call, STRADDLE_HALFWORD

    # Loop back with a conditional that does not straddle
    .balign 32
loop_window:
    c.addi a1, 1
    bnez a0, rvc_call_window

    la t0, result_sink
    sd a1, 0(t0)
    li a0, 0
    ld s0, 0(sp)
    ld ra, 8(sp)
    addi sp, sp, 16
    ret

    # Leaf whose c.jr ra return is the last halfword of its window
    .balign 32
rvc_leaf:
    c.addi a1, 5
    .rept 14
    c.nop
    .endr
rvc_return:
    c.jr ra
    check_offset rvc_leaf, rvc_return, LAST_HALFWORD

    # Leaf whose 4-byte return straddles the window end
    .balign 32
wide_leaf:
    c.addi a1, 7
    .rept 14
    c.nop
    .endr
    .option push
    .option norvc
wide_return:
    jalr zero, 0(ra)
    .option pop
    check_offset wide_leaf, wide_return, STRADDLE_HALFWORD

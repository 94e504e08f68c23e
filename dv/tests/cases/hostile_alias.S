# Branches that alias in every predictor table

    .equ SITE_SPACING, 16384
    .equ ROUND_COUNT, 300

    # Each site sits at the same offset of its own 16 KiB page, so the sites share
    # every index bit below bit 14. The branch direction comes from an LCG.
    .macro site index, next
    .balign SITE_SPACING
site_\index:
    mul a1, a1, a2
    add a1, a1, a3
    srli t0, a1, 40
    andi t0, t0, 1
    beqz t0, 1f
    addi a4, a4, 1
1:  j site_\next
    .endm

    .text
    .globl main
main:
    # Set up round count, LCG state and constants, taken count
    li a0, ROUND_COUNT
    li a1, 0x2545f4914f6cdd1d
    li a2, 6364136223846793005
    li a3, 1442695040888963407
    li a4, 0
    j site_0

    site 0, 1
    site 1, 2
    site 2, 3
    site 3, 4
    site 4, 5
    site 5, 6
    site 6, 7
    site 7, 8
    site 8, 9
    site 9, 10
    site 10, 11
    site 11, 12
    site 12, 13
    site 13, 14
    site 14, 15
    site 15, round_end

    .balign SITE_SPACING
site_round_end:
    addi a0, a0, -1
    beqz a0, done
    j site_0
done:
    la t0, result_sink
    sd a4, 0(t0)
    li a0, 0
    ret

# Dispatch sites whose PC hashes differ only in the bits that partitioned mode drops

    .equ OBJECT_COUNT, 48
    .equ PHASE_ROUNDS, 6
    .equ OBJECT_BYTES, 16

    # One dispatch site: an object pointer load, its type load, its method load and the call.
    # Site b sits 32 bytes after site a and site c 64 bytes after it, so the hashes of b's
    # loads and call differ from a's in bit 4 alone and c's loads in bit 5 alone. Site c's call
    # is moved down by one instruction to keep it off the PBT entry of the other two.
    .macro site name, flag, cursor, next, pad
    .balign 32
site_\name:
    beqz \flag, 1f
    ld a0, 0(\cursor)
    ld t0, 0(a0)
    ld t1, 0(t0)
    .rept \pad
    nop
    .endr
    jalr ra, 0(t1)
    add s4, s4, a0
1:  j \next
    .endm

    .option norvc
    .text
    .globl main
main:
    addi sp, sp, -16
    sd ra, 8(sp)

    # Give every object a type drawn from an LCG and fill the three pointer arrays
    la t3, pool
    la t4, pointers
    la t5, vtables
    li t6, 3 * OBJECT_COUNT
    li a1, 0x2545f4914f6cdd1d
    li a2, 6364136223846793005
    li a3, 1442695040888963407
fill:
    mul a1, a1, a2
    add a1, a1, a3
    srli t0, a1, 40
    andi t0, t0, 3
    slli t0, t0, 3
    add t0, t0, t5
    sd t0, 0(t3)
    sd t6, 8(t3)
    sd t3, 0(t4)
    addi t3, t3, OBJECT_BYTES
    addi t4, t4, 8
    addi t6, t6, -1
    bnez t6, fill

    # Run site a alone, then b, then c, then all three in turn
    li s4, 0
    li s10, 1
phase:
    andi s7, s10, 1
    srli t0, s10, 1
    andi s8, t0, 1
    srli t0, s10, 2
    andi s9, t0, 1
    li s11, PHASE_ROUNDS
    # Sites a and b take alternate pointers, so that their object loads keep one stride
    # when they run in turn
round:
    la s1, pointers
    addi s2, s1, 8
    addi s3, s1, 16 * OBJECT_COUNT
    li s5, OBJECT_COUNT
    j site_a

    .balign 256
    site a, s7, s1, site_b, 0
    site b, s8, s2, site_c, 0
    site c, s9, s3, step, 1

step:
    addi s1, s1, 16
    addi s2, s2, 16
    addi s3, s3, 8
    addi s5, s5, -1
    bnez s5, site_a
    addi s11, s11, -1
    bnez s11, round

    # Step the phase mask through 1, 2, 4 and 7
    li t0, 7
    beq s10, t0, done
    slli s10, s10, 1
    li t0, 8
    bne s10, t0, phase
    li s10, 7
    j phase
done:
    la t0, result_sink
    sd s4, 0(t0)
    ld ra, 8(sp)
    addi sp, sp, 16
    li a0, 0
    ret

    # Methods of the four types
method_0:
    ld t2, 8(a0)
    addi t2, t2, 1
    sd t2, 8(a0)
    mv a0, t2
    ret
method_1:
    ld t2, 8(a0)
    xori t2, t2, 0x55
    sd t2, 8(a0)
    mv a0, t2
    ret
method_2:
    ld t2, 8(a0)
    slli t2, t2, 1
    sd t2, 8(a0)
    mv a0, t2
    ret
method_3:
    ld t2, 8(a0)
    srli t2, t2, 1
    sd t2, 8(a0)
    mv a0, t2
    ret

    .section .rodata
    .balign 8
vtables:
    .dword method_0
    .dword method_1
    .dword method_2
    .dword method_3

    .bss
    .balign 16
pool:
    .zero 3 * OBJECT_COUNT * OBJECT_BYTES
pointers:
    .zero 3 * OBJECT_COUNT * 8

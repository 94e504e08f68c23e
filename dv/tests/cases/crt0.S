# Bare-metal start-up for the test programs

    .section .text.init, "ax", @progbits
    .globl _start
_start:
    # Set up stack, globals and the trap vector
    .option push
    .option norelax
    la gp, __global_pointer$
    .option pop
    la sp, __stack_top
    la t0, trap_entry
    csrw mtvec, t0

    # Enable the FPU
    li t0, 0x2000
    csrs mstatus, t0
    fscsr zero

    # Clear bss
    la t0, __bss_start
    la t1, __bss_end
1:  bgeu t0, t1, 2f
    sd zero, 0(t0)
    addi t0, t0, 8
    j 1b
2:
    call main

    # Read instret so that a test can compare it with the log
    .globl read_instret
read_instret:
    csrr t1, minstret
    la t0, instret_at_exit
    sd t1, 0(t0)

    # Report exit code a0 to the host
    .globl program_exit
program_exit:
    slli a0, a0, 1
    ori a0, a0, 1
    la t0, tohost
    sd a0, 0(t0)
3:  j 3b

    # Exit with code 0x800 + mcause on any trap
    .balign 4
trap_entry:
    csrr a0, mcause
    addi a0, a0, 0x7ff
    addi a0, a0, 1
    j program_exit

    .section .tohost, "aw", @progbits
    .balign 64
    .globl tohost
tohost:
    .dword 0
    .balign 64
    .globl fromhost
fromhost:
    .dword 0

    .bss
    .balign 8
    .globl instret_at_exit
instret_at_exit:
    .dword 0
    .globl result_sink
result_sink:
    .dword 0

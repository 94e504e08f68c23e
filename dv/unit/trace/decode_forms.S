# Every control-flow and memory form the decoder knows, with edge offsets
# Full-width forms are assembled with compression off so that none of them shrinks.

    .option norelax
    .text
    .globl forms_start
forms_start:
    # Conditional branches
    .option norvc
    beq x1, x2, . - 4096
    bne x3, x4, . + 4094
    blt x5, x6, . - 2
    bge x7, x8, . + 2
    bltu x30, x31, . - 2048
    bgeu x0, x9, . + 2048
    .option rvc
    c.beqz x8, . - 256
    c.bnez x15, . + 254
    c.beqz x12, . + 2
    c.bnez x9, . - 130

    # Direct jumps
    .option norvc
    jal x0, . - 1048576
    jal x1, . + 1048574
    jal x5, . - 2
    jal x3, . + 6
    .option rvc
    c.j . - 2048
    c.j . + 2046
    c.j . + 42

    # Indirect jumps, calls and returns
    .option norvc
    jalr x0, 0(x1)
    jalr x0, 2047(x5)
    jalr x0, -2048(x7)
    jalr x1, -4(x10)
    jalr x5, 8(x1)
    jalr x1, 0(x1)
    jalr x3, 0(x1)
    jalr x31, 12(x31)
    .option rvc
    c.jr x1
    c.jr x5
    c.jr x9
    c.jr x31
    c.jalr x1
    c.jalr x9
    c.jalr x5

    # Loads
    .option norvc
    lb x1, -2048(x2)
    lh x3, 2047(x4)
    lw x5, -1(x6)
    ld x31, 2040(x31)
    lbu x10, 0(x11)
    lhu x12, -2(x13)
    lwu x14, 4(x15)
    flw f1, -4(x8)
    fld f31, 8(x2)
    .option rvc
    c.lw x8, 124(x15)
    c.lw x15, 0(x8)
    c.lw x9, 64(x10)
    c.ld x9, 248(x8)
    c.ld x14, 8(x13)
    c.fld f8, 248(x9)
    c.fld f15, 16(x12)
    c.lwsp x1, 252(x2)
    c.lwsp x31, 0(x2)
    c.lwsp x7, 68(x2)
    c.ldsp x31, 504(x2)
    c.ldsp x1, 8(x2)
    c.ldsp x9, 264(x2)
    c.fldsp f0, 504(x2)
    c.fldsp f17, 40(x2)

    # Stores
    .option norvc
    sb x1, -2048(x2)
    sh x3, 2047(x4)
    sw x5, -33(x6)
    sd x31, 16(x30)
    fsw f2, 12(x9)
    fsd f30, -16(x2)
    .option rvc
    c.sw x8, 124(x15)
    c.sd x9, 248(x8)
    c.fsd f8, 248(x9)
    c.swsp x1, 252(x2)
    c.swsp x17, 4(x2)
    c.sdsp x31, 504(x2)
    c.sdsp x8, 64(x2)
    c.fsdsp f9, 504(x2)
    c.fsdsp f1, 72(x2)

    # Look-alikes that are neither control flow nor memory access
    c.mv x1, x2
    c.mv x5, x9
    c.add x1, x5
    c.add x9, x1
    c.ebreak
    c.nop
    c.addi x1, -1
    c.addiw x5, 3
    c.li x1, 31
    c.lui x5, 1
    c.addi16sp x2, -64
    c.addi4spn x8, x2, 16
    c.slli x1, 3
    c.srli x8, 1
    c.srai x9, 2
    c.andi x10, 5
    c.sub x8, x9
    c.xor x10, x11
    c.or x12, x13
    c.and x14, x15
    c.subw x8, x9
    c.addw x10, x11
    .option norvc
    lui x1, 0x12345
    auipc x5, 0
    addi x1, x1, 1
    ecall
    ebreak
    fence
    csrrw x1, mstatus, x2
    mul x1, x2, x3
    amoadd.d x1, x2, (x3)
    lr.d x5, (x6)
    sc.d x7, x8, (x9)
    fmadd.d f1, f2, f3, f4
    fcvt.d.l f1, x2
    mret

# Decoder coverage program for the fetch unit test. It is never executed, the
# testbench walks it in fetch order and checks every decoded instruction.
        .text
        .globl  start
start:
# Integer register-immediate and upper immediates
        addi    x1, x2, -1
        addi    x0, x0, 0
        addi    x31, x0, 2047
        slti    a0, a1, -2048
        sltiu   t0, t1, 17
        xori    s0, s1, -5
        ori     t6, t5, 0x7f
        andi    a5, zero, 12
        slli    a0, a1, 31
        srli    a2, a3, 1
        srai    a4, a5, 17
        lui     x19, 0xfffff
        lui     x0, 1
        auipc   ra, 0x12345
# Integer register-register and M
        add     x1, x2, x3
        sub     x29, x30, x31
        sll     a0, a1, zero
        slt     a2, a3, a4
        sltu    x0, t0, t1
        xor     s2, s3, s4
        srl     s5, s6, s7
        sra     s8, s9, s10
        or      t3, t4, t5
        and     ra, sp, gp
        mul     a0, a1, a2
        mulh    a3, a4, a5
        mulhsu  s0, s1, s2
        mulhu   x20, x21, x22
        div     a0, a1, a2
        divu    x25, x26, x27
        rem     t0, t1, t2
        remu    x0, x28, x29
# Branches and jumps
branch_target:
        beq     a0, a1, branch_target
        bne     x0, a1, forward
        blt     t0, t1, branch_target
        bge     s0, x0, forward
        bltu    x31, x30, branch_target
        bgeu    a2, a3, forward
        jal     ra, branch_target
        jal     x0, forward
        jalr    ra, 16(a0)
        jalr    x0, -4(x31)
forward:
# Loads and stores
        lb      a0, -1(a1)
        lh      a2, 2(sp)
        lw      x31, 2047(x30)
        lbu     t0, 0(t1)
        lhu     x0, -2048(a0)
        sb      a0, 3(a1)
        sh      x0, -2(sp)
        sw      x31, 2044(x1)
        flw     f0, 0(a0)
        flw     f31, -4(x29)
        fsw     f5, 8(sp)
        fsw     f31, -2048(x0)
        fence
        fence   rw, rw
        fence.tso
        fence   i, o
# Atomics
        amoswap.w       a0, a1, (a2)
        amoadd.w        x0, a1, (a2)
        amoxor.w.aq     t0, t1, (t2)
        amoand.w.rl     s0, s1, (s2)
        amoor.w.aqrl    x31, x30, (x29)
        amomin.w        a3, a4, (a5)
        amomax.w        a6, a7, (s3)
        amominu.w       s4, s5, (s6)
        amomaxu.w       s7, s8, (s9)
        .insn r 0x2f, 2, 0x14, a0, a1, a2
        .insn r 0x2f, 2, 0x16, x0, a1, a2
        .insn r 0x2f, 2, 0x14, x31, x1, x2
# fcsr access
        csrrw   a0, fcsr, a1
        csrrs   x0, fflags, a2
        csrrc   t0, frm, x0
        csrrwi  a3, frm, 3
        csrrsi  x0, fflags, 31
        csrrci  a4, fcsr, 1
        frcsr   a5
        fsflags t1
# Floating point
        fmadd.s   f1, f2, f3, f4
        fmadd.s   f7, f2, f3, f7, rtz
        fmsub.s   f8, f9, f10, f11, rdn
        fmsub.s   f12, f9, f10, f12
        fnmsub.s  f13, f14, f15, f16, rup
        fnmadd.s  f31, f30, f29, f31, rmm
        fnmadd.s  f17, f18, f19, f20, dyn
        fadd.s    f0, f1, f2
        fadd.s    f3, f4, f5, rne
        fsub.s    f6, f7, f8, rtz
        fmul.s    f9, f10, f11, rdn
        fdiv.s    f12, f13, f14, rup
        fsqrt.s   f15, f16, rmm
        fsgnj.s   f1, f2, f3
        fsgnjn.s  f4, f5, f6
        fsgnjx.s  f7, f8, f9
        fmin.s    f10, f11, f12
        fmax.s    f13, f14, f15
        fcvt.w.s  a0, f1, rtz
        fcvt.wu.s x0, f2
        fmv.x.w   t0, f31
        feq.s     a1, f1, f2
        flt.s     a2, f3, f4
        fle.s     x31, f5, f6
        fclass.s  a3, f7
        fcvt.s.w  f8, a4
        fcvt.s.wu f9, x0, rup
        fmv.w.x   f10, x31
# SIMT extension
ssy_here:
        .insn b 0x0b, 0, x0, x0, ssy_after
        .insn b 0x0b, 0, x0, x0, ssy_here
        .insn i 0x0b, 1, x0, x0, 0
        .insn i 0x0b, 2, x0, a0, 0
        .insn i 0x0b, 2, x0, x0, 0
        .insn i 0x0b, 3, x0, x0, 0
        .insn i 0x0b, 4, x0, x0, 0
ssy_after:
        .insn i 0x0b, 5, a0, x0, 0
        .insn i 0x0b, 5, a1, x0, 1
        .insn i 0x0b, 5, a2, x0, 2
        .insn i 0x0b, 5, a3, x0, 3
        .insn i 0x0b, 5, a4, x0, 4
        .insn i 0x0b, 5, a5, x0, 5
        .insn i 0x0b, 5, a6, x0, 6
        .insn i 0x0b, 5, a7, x0, 7
        .insn i 0x0b, 5, s2, x0, 8
        .insn i 0x0b, 5, s3, x0, 9
        .insn i 0x0b, 5, s4, x0, 10
        .insn i 0x0b, 5, s5, x0, 11
        .insn i 0x0b, 5, s6, x0, 12
        .insn i 0x0b, 5, s7, x0, 13
        .insn i 0x0b, 5, x31, x0, 14
        .insn i 0x0b, 5, x0, x0, 0
        .insn r 0x0b, 6, 0, x5, x6, x0
        .insn r 0x0b, 6, 0, x0, x0, x0
        .insn r 0x0b, 6, 7, f1, f2, f31
        .insn r 0x0b, 6, 2, x31, f0, x1
        .insn r 0x0b, 6, 5, f0, x0, f4
# Special functions
        .insn r 0x2b, 0, 0, f1, f2, f0
        .insn r 0x2b, 0, 1, f3, f31, f0
        .insn r 0x2b, 0, 2, f30, f4, f0
        .insn r 0x2b, 0, 3, f5, f6, f0
# Illegal: reserved atomics, SYSTEM and FENCE.I
        lr.w    a0, (a1)
        sc.w    a0, a1, (a2)
        .insn r 0x2f, 3, 0x00, a0, a1, a2
        .insn r 0x2f, 2, 0x0c, a0, a1, a2
        ecall
        ebreak
        wfi
        mret
        fence.i
        .insn i 0x73, 4, a0, a1, 1
# Illegal: other CSRs
        csrr    a0, mstatus
        csrrw   a0, cycle, a1
        csrrwi  a0, 0x004, 1
        csrrs   a0, 0x800, x0
# Illegal: reserved rounding modes and FP fields
        .insn r 0x53, 5, 0x00, f1, f2, f3
        .insn r 0x53, 6, 0x08, f1, f2, f3
        .insn r4 0x43, 5, 0, f1, f2, f3, f4
        .insn r4 0x4f, 6, 0, f1, f2, f3, f4
        .insn r 0x53, 5, 0x60, a0, f1, x0
        .insn r 0x53, 6, 0x68, f1, a0, x0
        .insn r 0x53, 0, 0x2c, f1, f2, f3
        .insn r4 0x43, 0, 1, f1, f2, f3, f4
        .insn r 0x53, 3, 0x10, f1, f2, f3
        .insn r 0x53, 2, 0x14, f1, f2, f3
        .insn r 0x53, 3, 0x50, a0, f2, f3
        .insn r 0x53, 0, 0x70, a0, f2, f1
        .insn r 0x53, 0, 0x60, a0, f2, f2
        .insn r 0x53, 0, 0x02, f1, f2, f3
        .insn i 0x07, 3, f1, a0, 0
        .insn s 0x27, 1, f1, 0(a0)
# Illegal: reserved SIMT and special-function fields
        .insn i 0x0b, 7, x0, x0, 0
        .insn r 0x0b, 7, 1, a0, a1, a2
        .insn i 0x0b, 5, a0, x0, 15
        .insn i 0x0b, 5, a0, x0, 16
        .insn i 0x0b, 5, a0, a1, 0
        .insn i 0x0b, 1, x0, x0, 1
        .insn i 0x0b, 3, a0, x0, 0
        .insn i 0x0b, 4, x0, a1, 0
        .insn i 0x0b, 2, x0, a0, 4
        .insn b 0x0b, 0, x0, a0, ssy_here
        .insn r 0x0b, 6, 8, x1, x2, x3
        .insn r 0x2b, 1, 0, f1, f2, f0
        .insn r 0x2b, 0, 0, f1, f2, f1
        .insn r 0x2b, 0, 4, f1, f2, f0
# Illegal: reserved base fields and other opcodes
        .insn r 0x33, 0, 0x20, a0, a1, a2
        .insn r 0x33, 1, 0x20, a0, a1, a2
        .insn r 0x33, 0, 0x02, a0, a1, a2
        .insn i 0x13, 1, a0, a1, 0x400
        .insn i 0x13, 5, a0, a1, 0x200
        .insn i 0x03, 3, a0, a1, 0
        .insn i 0x03, 6, a0, a1, 0
        .insn s 0x23, 3, a0, 0(a1)
        .insn b 0x63, 2, a0, a1, ssy_here
        .insn i 0x67, 1, a0, a1, 0
        .insn i 0x0f, 2, x0, x0, 0
        .word   0x00000000
        .word   0xffffffff
        .word   0x00000001
        .word   0x0000007b
        .word   0x0000005b
# Register fields that only fit the larger allocations
        add     x19, x20, x21
        fadd.s  f11, f12, f13
        fmadd.s f1, f2, f3, f11
        lw      x8, 0(x7)
        flw     f4, 0(x8)
        fsw     f3, 0(x7)
        .insn r 0x0b, 6, 4, x1, x2, f4
        .insn r 0x0b, 6, 0, x8, x1, x2
        .insn r 0x2f, 2, 0x14, x8, x1, x2
        .insn i 0x0b, 2, x0, x9, 0
        .insn i 0x0b, 5, x12, x0, 3
        csrrw   x10, fcsr, x11
        csrrwi  x1, frm, 31
        fcvt.s.w f12, x7
        fcvt.w.s x7, f12
        jalr    x0, 0(x8)
        beq     x8, x1, ssy_here
end:

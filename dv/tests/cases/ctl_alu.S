# ============================================================================
# ctl_alu.S  Every RV32IM computational, branch, jump and memory instruction
# ============================================================================

# Expected values were worked out from the RV32IM definitions, with the
# divide by zero and overflow cases of the M extension. The program uses no
# CSR, so it also runs on the ISA simulator.

#include "ctl_macros.inc"

        .text
        .globl  main
main:
# ============================================================================
# Upper immediates
# ============================================================================
        lui     a3, 0xABCDE
        EXPECT  a3, 0xABCDE000, 1
1:      auipc   a3, 0x1
        la      a4, 1b
        sub     a3, a3, a4
        EXPECT  a3, 0x1000, 2

# ============================================================================
# Branches, taken and not taken
# ============================================================================
        li      a1, -5
        li      a2, 7
        li      a4, 0
        beq     a1, a1, 1f
        j       branch_fail
1:      bne     a1, a2, 1f
        j       branch_fail
1:      blt     a1, a2, 1f
        j       branch_fail
1:      bge     a2, a1, 1f
        j       branch_fail
1:      bltu    a2, a1, 1f
        j       branch_fail
1:      bgeu    a1, a2, 1f
        j       branch_fail
1:      bge     a1, a1, 1f
        j       branch_fail
1:      bgeu    a2, a2, 1f
        j       branch_fail
1:      beq     a1, a2, branch_fail
        bne     a1, a1, branch_fail
        blt     a2, a1, branch_fail
        bge     a1, a2, branch_fail
        bltu    a1, a2, branch_fail
        bgeu    a2, a1, branch_fail
        blt     a1, a1, branch_fail
        bltu    a2, a2, branch_fail
        j       jumps

branch_fail:
        li      a0, 3
        j       mbp_exit

# ============================================================================
# Jumps and links
# ============================================================================
jumps:
        jal     a5, 1f
2:      j       jump_fail
1:      la      a4, 2b
        EXPECT_EQ a5, a4, 4
        la      a4, 3f
        addi    a4, a4, -3
        jalr    a5, 3(a4)
4:      j       jump_fail
3:      la      a4, 4b
        EXPECT_EQ a5, a4, 5

        # jalr clears bit 0 of the target
        la      a4, 5f
        addi    a4, a4, 1
        jalr    x0, 0(a4)
        j       jump_fail
5:      jal     x0, memory

jump_fail:
        li      a0, 6
        j       mbp_exit

# ============================================================================
# Loads and stores of every size
# ============================================================================
memory:
        li      s0, DTCM_BASE + 0x400
        li      a1, 0x8081F2F3
        sw      a1, 0(s0)
        lw      a3, 0(s0)
        EXPECT  a3, 0x8081F2F3, 7
        lb      a3, 0(s0)
        EXPECT  a3, 0xFFFFFFF3, 8
        lb      a3, 2(s0)
        EXPECT  a3, 0xFFFFFF81, 9
        lbu     a3, 3(s0)
        EXPECT  a3, 0x00000080, 10
        lh      a3, 0(s0)
        EXPECT  a3, 0xFFFFF2F3, 11
        lhu     a3, 2(s0)
        EXPECT  a3, 0x00008081, 12
        li      a1, 0x5A
        sb      a1, 1(s0)
        lw      a3, 0(s0)
        EXPECT  a3, 0x80815AF3, 13
        li      a1, 0x1234
        sh      a1, 2(s0)
        lw      a3, 0(s0)
        EXPECT  a3, 0x12345AF3, 14
        sb      a1, 3(s0)
        lhu     a3, 2(s0)
        EXPECT  a3, 0x3434, 15
        lh      a3, -2(s0)
        sw      zero, -4(s0)
        lw      a3, -4(s0)
        EXPECT  a3, 0, 16
        fence

# ============================================================================
# Register-register and immediate operations
# ============================================================================
# add
        li      a1, 0x00000000
        li      a2, 0x00000000
        add     a3, a1, a2
        EXPECT  a3, 0x00000000, 17
        li      a1, 0x00000000
        li      a2, 0xffffffff
        add     a3, a1, a2
        EXPECT  a3, 0xffffffff, 18
        li      a1, 0x00000000
        li      a2, 0xfffffffe
        add     a3, a1, a2
        EXPECT  a3, 0xfffffffe, 19
        li      a1, 0x00000001
        li      a2, 0x00000002
        add     a3, a1, a2
        EXPECT  a3, 0x00000003, 20
        li      a1, 0x00000001
        li      a2, 0x7fffffff
        add     a3, a1, a2
        EXPECT  a3, 0x80000000, 21
        li      a1, 0x00000002
        li      a2, 0x00000001
        add     a3, a1, a2
        EXPECT  a3, 0x00000003, 22
        li      a1, 0x00000002
        li      a2, 0x80000000
        add     a3, a1, a2
        EXPECT  a3, 0x80000002, 23
        li      a1, 0xffffffff
        li      a2, 0x00000000
        add     a3, a1, a2
        EXPECT  a3, 0xffffffff, 24
        li      a1, 0xffffffff
        li      a2, 0xffffffff
        add     a3, a1, a2
        EXPECT  a3, 0xfffffffe, 25
        li      a1, 0xffffffff
        li      a2, 0xfffffffe
        add     a3, a1, a2
        EXPECT  a3, 0xfffffffd, 26
        li      a1, 0x80000000
        li      a2, 0x00000002
        add     a3, a1, a2
        EXPECT  a3, 0x80000002, 27
        li      a1, 0x80000000
        li      a2, 0x7fffffff
        add     a3, a1, a2
        EXPECT  a3, 0xffffffff, 28
        li      a1, 0x7fffffff
        li      a2, 0x00000001
        add     a3, a1, a2
        EXPECT  a3, 0x80000000, 29
        li      a1, 0x7fffffff
        li      a2, 0x80000000
        add     a3, a1, a2
        EXPECT  a3, 0xffffffff, 30
        li      a1, 0xfffffffe
        li      a2, 0x00000000
        add     a3, a1, a2
        EXPECT  a3, 0xfffffffe, 31
        li      a1, 0xfffffffe
        li      a2, 0xffffffff
        add     a3, a1, a2
        EXPECT  a3, 0xfffffffd, 32
        li      a1, 0xfffffffe
        li      a2, 0xfffffffe
        add     a3, a1, a2
        EXPECT  a3, 0xfffffffc, 33
        li      a1, 0xa6a3a450
        li      a2, 0x0c5c7fd0
        add     a3, a1, a2
        EXPECT  a3, 0xb3002420, 34
        li      a1, 0x5d9dc9f8
        li      a2, 0x9531985d
        add     a3, a1, a2
        EXPECT  a3, 0xf2cf6255, 35
# sub
        li      a1, 0x00000000
        li      a2, 0x00000000
        sub     a3, a1, a2
        EXPECT  a3, 0x00000000, 36
        li      a1, 0x00000000
        li      a2, 0xffffffff
        sub     a3, a1, a2
        EXPECT  a3, 0x00000001, 37
        li      a1, 0x00000000
        li      a2, 0xfffffffe
        sub     a3, a1, a2
        EXPECT  a3, 0x00000002, 38
        li      a1, 0x00000001
        li      a2, 0x00000002
        sub     a3, a1, a2
        EXPECT  a3, 0xffffffff, 39
        li      a1, 0x00000001
        li      a2, 0x7fffffff
        sub     a3, a1, a2
        EXPECT  a3, 0x80000002, 40
        li      a1, 0x00000002
        li      a2, 0x00000001
        sub     a3, a1, a2
        EXPECT  a3, 0x00000001, 41
        li      a1, 0x00000002
        li      a2, 0x80000000
        sub     a3, a1, a2
        EXPECT  a3, 0x80000002, 42
        li      a1, 0xffffffff
        li      a2, 0x00000000
        sub     a3, a1, a2
        EXPECT  a3, 0xffffffff, 43
        li      a1, 0xffffffff
        li      a2, 0xffffffff
        sub     a3, a1, a2
        EXPECT  a3, 0x00000000, 44
        li      a1, 0xffffffff
        li      a2, 0xfffffffe
        sub     a3, a1, a2
        EXPECT  a3, 0x00000001, 45
        li      a1, 0x80000000
        li      a2, 0x00000002
        sub     a3, a1, a2
        EXPECT  a3, 0x7ffffffe, 46
        li      a1, 0x80000000
        li      a2, 0x7fffffff
        sub     a3, a1, a2
        EXPECT  a3, 0x00000001, 47
        li      a1, 0x7fffffff
        li      a2, 0x00000001
        sub     a3, a1, a2
        EXPECT  a3, 0x7ffffffe, 48
        li      a1, 0x7fffffff
        li      a2, 0x80000000
        sub     a3, a1, a2
        EXPECT  a3, 0xffffffff, 49
        li      a1, 0xfffffffe
        li      a2, 0x00000000
        sub     a3, a1, a2
        EXPECT  a3, 0xfffffffe, 50
        li      a1, 0xfffffffe
        li      a2, 0xffffffff
        sub     a3, a1, a2
        EXPECT  a3, 0xffffffff, 51
        li      a1, 0xfffffffe
        li      a2, 0xfffffffe
        sub     a3, a1, a2
        EXPECT  a3, 0x00000000, 52
        li      a1, 0xa6a3a450
        li      a2, 0x0c5c7fd0
        sub     a3, a1, a2
        EXPECT  a3, 0x9a472480, 53
        li      a1, 0x5d9dc9f8
        li      a2, 0x9531985d
        sub     a3, a1, a2
        EXPECT  a3, 0xc86c319b, 54
# sll
        li      a1, 0x00000000
        li      a2, 0x00000000
        sll     a3, a1, a2
        EXPECT  a3, 0x00000000, 55
        li      a1, 0x00000000
        li      a2, 0xffffffff
        sll     a3, a1, a2
        EXPECT  a3, 0x00000000, 56
        li      a1, 0x00000000
        li      a2, 0xfffffffe
        sll     a3, a1, a2
        EXPECT  a3, 0x00000000, 57
        li      a1, 0x00000001
        li      a2, 0x00000002
        sll     a3, a1, a2
        EXPECT  a3, 0x00000004, 58
        li      a1, 0x00000001
        li      a2, 0x7fffffff
        sll     a3, a1, a2
        EXPECT  a3, 0x80000000, 59
        li      a1, 0x00000002
        li      a2, 0x00000001
        sll     a3, a1, a2
        EXPECT  a3, 0x00000004, 60
        li      a1, 0x00000002
        li      a2, 0x80000000
        sll     a3, a1, a2
        EXPECT  a3, 0x00000002, 61
        li      a1, 0xffffffff
        li      a2, 0x00000000
        sll     a3, a1, a2
        EXPECT  a3, 0xffffffff, 62
        li      a1, 0xffffffff
        li      a2, 0xffffffff
        sll     a3, a1, a2
        EXPECT  a3, 0x80000000, 63
        li      a1, 0xffffffff
        li      a2, 0xfffffffe
        sll     a3, a1, a2
        EXPECT  a3, 0xc0000000, 64
        li      a1, 0x80000000
        li      a2, 0x00000002
        sll     a3, a1, a2
        EXPECT  a3, 0x00000000, 65
        li      a1, 0x80000000
        li      a2, 0x7fffffff
        sll     a3, a1, a2
        EXPECT  a3, 0x00000000, 66
        li      a1, 0x7fffffff
        li      a2, 0x00000001
        sll     a3, a1, a2
        EXPECT  a3, 0xfffffffe, 67
        li      a1, 0x7fffffff
        li      a2, 0x80000000
        sll     a3, a1, a2
        EXPECT  a3, 0x7fffffff, 68
        li      a1, 0xfffffffe
        li      a2, 0x00000000
        sll     a3, a1, a2
        EXPECT  a3, 0xfffffffe, 69
        li      a1, 0xfffffffe
        li      a2, 0xffffffff
        sll     a3, a1, a2
        EXPECT  a3, 0x00000000, 70
        li      a1, 0xfffffffe
        li      a2, 0xfffffffe
        sll     a3, a1, a2
        EXPECT  a3, 0x80000000, 71
        li      a1, 0xa6a3a450
        li      a2, 0x0c5c7fd0
        sll     a3, a1, a2
        EXPECT  a3, 0xa4500000, 72
        li      a1, 0x5d9dc9f8
        li      a2, 0x9531985d
        sll     a3, a1, a2
        EXPECT  a3, 0x00000000, 73
# slt
        li      a1, 0x00000000
        li      a2, 0x00000000
        slt     a3, a1, a2
        EXPECT  a3, 0x00000000, 74
        li      a1, 0x00000000
        li      a2, 0xffffffff
        slt     a3, a1, a2
        EXPECT  a3, 0x00000000, 75
        li      a1, 0x00000000
        li      a2, 0xfffffffe
        slt     a3, a1, a2
        EXPECT  a3, 0x00000000, 76
        li      a1, 0x00000001
        li      a2, 0x00000002
        slt     a3, a1, a2
        EXPECT  a3, 0x00000001, 77
        li      a1, 0x00000001
        li      a2, 0x7fffffff
        slt     a3, a1, a2
        EXPECT  a3, 0x00000001, 78
        li      a1, 0x00000002
        li      a2, 0x00000001
        slt     a3, a1, a2
        EXPECT  a3, 0x00000000, 79
        li      a1, 0x00000002
        li      a2, 0x80000000
        slt     a3, a1, a2
        EXPECT  a3, 0x00000000, 80
        li      a1, 0xffffffff
        li      a2, 0x00000000
        slt     a3, a1, a2
        EXPECT  a3, 0x00000001, 81
        li      a1, 0xffffffff
        li      a2, 0xffffffff
        slt     a3, a1, a2
        EXPECT  a3, 0x00000000, 82
        li      a1, 0xffffffff
        li      a2, 0xfffffffe
        slt     a3, a1, a2
        EXPECT  a3, 0x00000000, 83
        li      a1, 0x80000000
        li      a2, 0x00000002
        slt     a3, a1, a2
        EXPECT  a3, 0x00000001, 84
        li      a1, 0x80000000
        li      a2, 0x7fffffff
        slt     a3, a1, a2
        EXPECT  a3, 0x00000001, 85
        li      a1, 0x7fffffff
        li      a2, 0x00000001
        slt     a3, a1, a2
        EXPECT  a3, 0x00000000, 86
        li      a1, 0x7fffffff
        li      a2, 0x80000000
        slt     a3, a1, a2
        EXPECT  a3, 0x00000000, 87
        li      a1, 0xfffffffe
        li      a2, 0x00000000
        slt     a3, a1, a2
        EXPECT  a3, 0x00000001, 88
        li      a1, 0xfffffffe
        li      a2, 0xffffffff
        slt     a3, a1, a2
        EXPECT  a3, 0x00000001, 89
        li      a1, 0xfffffffe
        li      a2, 0xfffffffe
        slt     a3, a1, a2
        EXPECT  a3, 0x00000000, 90
        li      a1, 0xa6a3a450
        li      a2, 0x0c5c7fd0
        slt     a3, a1, a2
        EXPECT  a3, 0x00000001, 91
        li      a1, 0x5d9dc9f8
        li      a2, 0x9531985d
        slt     a3, a1, a2
        EXPECT  a3, 0x00000000, 92
# sltu
        li      a1, 0x00000000
        li      a2, 0x00000000
        sltu    a3, a1, a2
        EXPECT  a3, 0x00000000, 93
        li      a1, 0x00000000
        li      a2, 0xffffffff
        sltu    a3, a1, a2
        EXPECT  a3, 0x00000001, 94
        li      a1, 0x00000000
        li      a2, 0xfffffffe
        sltu    a3, a1, a2
        EXPECT  a3, 0x00000001, 95
        li      a1, 0x00000001
        li      a2, 0x00000002
        sltu    a3, a1, a2
        EXPECT  a3, 0x00000001, 96
        li      a1, 0x00000001
        li      a2, 0x7fffffff
        sltu    a3, a1, a2
        EXPECT  a3, 0x00000001, 97
        li      a1, 0x00000002
        li      a2, 0x00000001
        sltu    a3, a1, a2
        EXPECT  a3, 0x00000000, 98
        li      a1, 0x00000002
        li      a2, 0x80000000
        sltu    a3, a1, a2
        EXPECT  a3, 0x00000001, 99
        li      a1, 0xffffffff
        li      a2, 0x00000000
        sltu    a3, a1, a2
        EXPECT  a3, 0x00000000, 100
        li      a1, 0xffffffff
        li      a2, 0xffffffff
        sltu    a3, a1, a2
        EXPECT  a3, 0x00000000, 101
        li      a1, 0xffffffff
        li      a2, 0xfffffffe
        sltu    a3, a1, a2
        EXPECT  a3, 0x00000000, 102
        li      a1, 0x80000000
        li      a2, 0x00000002
        sltu    a3, a1, a2
        EXPECT  a3, 0x00000000, 103
        li      a1, 0x80000000
        li      a2, 0x7fffffff
        sltu    a3, a1, a2
        EXPECT  a3, 0x00000000, 104
        li      a1, 0x7fffffff
        li      a2, 0x00000001
        sltu    a3, a1, a2
        EXPECT  a3, 0x00000000, 105
        li      a1, 0x7fffffff
        li      a2, 0x80000000
        sltu    a3, a1, a2
        EXPECT  a3, 0x00000001, 106
        li      a1, 0xfffffffe
        li      a2, 0x00000000
        sltu    a3, a1, a2
        EXPECT  a3, 0x00000000, 107
        li      a1, 0xfffffffe
        li      a2, 0xffffffff
        sltu    a3, a1, a2
        EXPECT  a3, 0x00000001, 108
        li      a1, 0xfffffffe
        li      a2, 0xfffffffe
        sltu    a3, a1, a2
        EXPECT  a3, 0x00000000, 109
        li      a1, 0xa6a3a450
        li      a2, 0x0c5c7fd0
        sltu    a3, a1, a2
        EXPECT  a3, 0x00000000, 110
        li      a1, 0x5d9dc9f8
        li      a2, 0x9531985d
        sltu    a3, a1, a2
        EXPECT  a3, 0x00000001, 111
# xor
        li      a1, 0x00000000
        li      a2, 0x00000000
        xor     a3, a1, a2
        EXPECT  a3, 0x00000000, 112
        li      a1, 0x00000000
        li      a2, 0xffffffff
        xor     a3, a1, a2
        EXPECT  a3, 0xffffffff, 113
        li      a1, 0x00000000
        li      a2, 0xfffffffe
        xor     a3, a1, a2
        EXPECT  a3, 0xfffffffe, 114
        li      a1, 0x00000001
        li      a2, 0x00000002
        xor     a3, a1, a2
        EXPECT  a3, 0x00000003, 115
        li      a1, 0x00000001
        li      a2, 0x7fffffff
        xor     a3, a1, a2
        EXPECT  a3, 0x7ffffffe, 116
        li      a1, 0x00000002
        li      a2, 0x00000001
        xor     a3, a1, a2
        EXPECT  a3, 0x00000003, 117
        li      a1, 0x00000002
        li      a2, 0x80000000
        xor     a3, a1, a2
        EXPECT  a3, 0x80000002, 118
        li      a1, 0xffffffff
        li      a2, 0x00000000
        xor     a3, a1, a2
        EXPECT  a3, 0xffffffff, 119
        li      a1, 0xffffffff
        li      a2, 0xffffffff
        xor     a3, a1, a2
        EXPECT  a3, 0x00000000, 120
        li      a1, 0xffffffff
        li      a2, 0xfffffffe
        xor     a3, a1, a2
        EXPECT  a3, 0x00000001, 121
        li      a1, 0x80000000
        li      a2, 0x00000002
        xor     a3, a1, a2
        EXPECT  a3, 0x80000002, 122
        li      a1, 0x80000000
        li      a2, 0x7fffffff
        xor     a3, a1, a2
        EXPECT  a3, 0xffffffff, 123
        li      a1, 0x7fffffff
        li      a2, 0x00000001
        xor     a3, a1, a2
        EXPECT  a3, 0x7ffffffe, 124
        li      a1, 0x7fffffff
        li      a2, 0x80000000
        xor     a3, a1, a2
        EXPECT  a3, 0xffffffff, 125
        li      a1, 0xfffffffe
        li      a2, 0x00000000
        xor     a3, a1, a2
        EXPECT  a3, 0xfffffffe, 126
        li      a1, 0xfffffffe
        li      a2, 0xffffffff
        xor     a3, a1, a2
        EXPECT  a3, 0x00000001, 127
        li      a1, 0xfffffffe
        li      a2, 0xfffffffe
        xor     a3, a1, a2
        EXPECT  a3, 0x00000000, 128
        li      a1, 0xa6a3a450
        li      a2, 0x0c5c7fd0
        xor     a3, a1, a2
        EXPECT  a3, 0xaaffdb80, 129
        li      a1, 0x5d9dc9f8
        li      a2, 0x9531985d
        xor     a3, a1, a2
        EXPECT  a3, 0xc8ac51a5, 130
# srl
        li      a1, 0x00000000
        li      a2, 0x00000000
        srl     a3, a1, a2
        EXPECT  a3, 0x00000000, 131
        li      a1, 0x00000000
        li      a2, 0xffffffff
        srl     a3, a1, a2
        EXPECT  a3, 0x00000000, 132
        li      a1, 0x00000000
        li      a2, 0xfffffffe
        srl     a3, a1, a2
        EXPECT  a3, 0x00000000, 133
        li      a1, 0x00000001
        li      a2, 0x00000002
        srl     a3, a1, a2
        EXPECT  a3, 0x00000000, 134
        li      a1, 0x00000001
        li      a2, 0x7fffffff
        srl     a3, a1, a2
        EXPECT  a3, 0x00000000, 135
        li      a1, 0x00000002
        li      a2, 0x00000001
        srl     a3, a1, a2
        EXPECT  a3, 0x00000001, 136
        li      a1, 0x00000002
        li      a2, 0x80000000
        srl     a3, a1, a2
        EXPECT  a3, 0x00000002, 137
        li      a1, 0xffffffff
        li      a2, 0x00000000
        srl     a3, a1, a2
        EXPECT  a3, 0xffffffff, 138
        li      a1, 0xffffffff
        li      a2, 0xffffffff
        srl     a3, a1, a2
        EXPECT  a3, 0x00000001, 139
        li      a1, 0xffffffff
        li      a2, 0xfffffffe
        srl     a3, a1, a2
        EXPECT  a3, 0x00000003, 140
        li      a1, 0x80000000
        li      a2, 0x00000002
        srl     a3, a1, a2
        EXPECT  a3, 0x20000000, 141
        li      a1, 0x80000000
        li      a2, 0x7fffffff
        srl     a3, a1, a2
        EXPECT  a3, 0x00000001, 142
        li      a1, 0x7fffffff
        li      a2, 0x00000001
        srl     a3, a1, a2
        EXPECT  a3, 0x3fffffff, 143
        li      a1, 0x7fffffff
        li      a2, 0x80000000
        srl     a3, a1, a2
        EXPECT  a3, 0x7fffffff, 144
        li      a1, 0xfffffffe
        li      a2, 0x00000000
        srl     a3, a1, a2
        EXPECT  a3, 0xfffffffe, 145
        li      a1, 0xfffffffe
        li      a2, 0xffffffff
        srl     a3, a1, a2
        EXPECT  a3, 0x00000001, 146
        li      a1, 0xfffffffe
        li      a2, 0xfffffffe
        srl     a3, a1, a2
        EXPECT  a3, 0x00000003, 147
        li      a1, 0xa6a3a450
        li      a2, 0x0c5c7fd0
        srl     a3, a1, a2
        EXPECT  a3, 0x0000a6a3, 148
        li      a1, 0x5d9dc9f8
        li      a2, 0x9531985d
        srl     a3, a1, a2
        EXPECT  a3, 0x00000002, 149
# sra
        li      a1, 0x00000000
        li      a2, 0x00000000
        sra     a3, a1, a2
        EXPECT  a3, 0x00000000, 150
        li      a1, 0x00000000
        li      a2, 0xffffffff
        sra     a3, a1, a2
        EXPECT  a3, 0x00000000, 151
        li      a1, 0x00000000
        li      a2, 0xfffffffe
        sra     a3, a1, a2
        EXPECT  a3, 0x00000000, 152
        li      a1, 0x00000001
        li      a2, 0x00000002
        sra     a3, a1, a2
        EXPECT  a3, 0x00000000, 153
        li      a1, 0x00000001
        li      a2, 0x7fffffff
        sra     a3, a1, a2
        EXPECT  a3, 0x00000000, 154
        li      a1, 0x00000002
        li      a2, 0x00000001
        sra     a3, a1, a2
        EXPECT  a3, 0x00000001, 155
        li      a1, 0x00000002
        li      a2, 0x80000000
        sra     a3, a1, a2
        EXPECT  a3, 0x00000002, 156
        li      a1, 0xffffffff
        li      a2, 0x00000000
        sra     a3, a1, a2
        EXPECT  a3, 0xffffffff, 157
        li      a1, 0xffffffff
        li      a2, 0xffffffff
        sra     a3, a1, a2
        EXPECT  a3, 0xffffffff, 158
        li      a1, 0xffffffff
        li      a2, 0xfffffffe
        sra     a3, a1, a2
        EXPECT  a3, 0xffffffff, 159
        li      a1, 0x80000000
        li      a2, 0x00000002
        sra     a3, a1, a2
        EXPECT  a3, 0xe0000000, 160
        li      a1, 0x80000000
        li      a2, 0x7fffffff
        sra     a3, a1, a2
        EXPECT  a3, 0xffffffff, 161
        li      a1, 0x7fffffff
        li      a2, 0x00000001
        sra     a3, a1, a2
        EXPECT  a3, 0x3fffffff, 162
        li      a1, 0x7fffffff
        li      a2, 0x80000000
        sra     a3, a1, a2
        EXPECT  a3, 0x7fffffff, 163
        li      a1, 0xfffffffe
        li      a2, 0x00000000
        sra     a3, a1, a2
        EXPECT  a3, 0xfffffffe, 164
        li      a1, 0xfffffffe
        li      a2, 0xffffffff
        sra     a3, a1, a2
        EXPECT  a3, 0xffffffff, 165
        li      a1, 0xfffffffe
        li      a2, 0xfffffffe
        sra     a3, a1, a2
        EXPECT  a3, 0xffffffff, 166
        li      a1, 0xa6a3a450
        li      a2, 0x0c5c7fd0
        sra     a3, a1, a2
        EXPECT  a3, 0xffffa6a3, 167
        li      a1, 0x5d9dc9f8
        li      a2, 0x9531985d
        sra     a3, a1, a2
        EXPECT  a3, 0x00000002, 168
# or
        li      a1, 0x00000000
        li      a2, 0x00000000
        or      a3, a1, a2
        EXPECT  a3, 0x00000000, 169
        li      a1, 0x00000000
        li      a2, 0xffffffff
        or      a3, a1, a2
        EXPECT  a3, 0xffffffff, 170
        li      a1, 0x00000000
        li      a2, 0xfffffffe
        or      a3, a1, a2
        EXPECT  a3, 0xfffffffe, 171
        li      a1, 0x00000001
        li      a2, 0x00000002
        or      a3, a1, a2
        EXPECT  a3, 0x00000003, 172
        li      a1, 0x00000001
        li      a2, 0x7fffffff
        or      a3, a1, a2
        EXPECT  a3, 0x7fffffff, 173
        li      a1, 0x00000002
        li      a2, 0x00000001
        or      a3, a1, a2
        EXPECT  a3, 0x00000003, 174
        li      a1, 0x00000002
        li      a2, 0x80000000
        or      a3, a1, a2
        EXPECT  a3, 0x80000002, 175
        li      a1, 0xffffffff
        li      a2, 0x00000000
        or      a3, a1, a2
        EXPECT  a3, 0xffffffff, 176
        li      a1, 0xffffffff
        li      a2, 0xffffffff
        or      a3, a1, a2
        EXPECT  a3, 0xffffffff, 177
        li      a1, 0xffffffff
        li      a2, 0xfffffffe
        or      a3, a1, a2
        EXPECT  a3, 0xffffffff, 178
        li      a1, 0x80000000
        li      a2, 0x00000002
        or      a3, a1, a2
        EXPECT  a3, 0x80000002, 179
        li      a1, 0x80000000
        li      a2, 0x7fffffff
        or      a3, a1, a2
        EXPECT  a3, 0xffffffff, 180
        li      a1, 0x7fffffff
        li      a2, 0x00000001
        or      a3, a1, a2
        EXPECT  a3, 0x7fffffff, 181
        li      a1, 0x7fffffff
        li      a2, 0x80000000
        or      a3, a1, a2
        EXPECT  a3, 0xffffffff, 182
        li      a1, 0xfffffffe
        li      a2, 0x00000000
        or      a3, a1, a2
        EXPECT  a3, 0xfffffffe, 183
        li      a1, 0xfffffffe
        li      a2, 0xffffffff
        or      a3, a1, a2
        EXPECT  a3, 0xffffffff, 184
        li      a1, 0xfffffffe
        li      a2, 0xfffffffe
        or      a3, a1, a2
        EXPECT  a3, 0xfffffffe, 185
        li      a1, 0xa6a3a450
        li      a2, 0x0c5c7fd0
        or      a3, a1, a2
        EXPECT  a3, 0xaeffffd0, 186
        li      a1, 0x5d9dc9f8
        li      a2, 0x9531985d
        or      a3, a1, a2
        EXPECT  a3, 0xddbdd9fd, 187
# and
        li      a1, 0x00000000
        li      a2, 0x00000000
        and     a3, a1, a2
        EXPECT  a3, 0x00000000, 188
        li      a1, 0x00000000
        li      a2, 0xffffffff
        and     a3, a1, a2
        EXPECT  a3, 0x00000000, 189
        li      a1, 0x00000000
        li      a2, 0xfffffffe
        and     a3, a1, a2
        EXPECT  a3, 0x00000000, 190
        li      a1, 0x00000001
        li      a2, 0x00000002
        and     a3, a1, a2
        EXPECT  a3, 0x00000000, 191
        li      a1, 0x00000001
        li      a2, 0x7fffffff
        and     a3, a1, a2
        EXPECT  a3, 0x00000001, 192
        li      a1, 0x00000002
        li      a2, 0x00000001
        and     a3, a1, a2
        EXPECT  a3, 0x00000000, 193
        li      a1, 0x00000002
        li      a2, 0x80000000
        and     a3, a1, a2
        EXPECT  a3, 0x00000000, 194
        li      a1, 0xffffffff
        li      a2, 0x00000000
        and     a3, a1, a2
        EXPECT  a3, 0x00000000, 195
        li      a1, 0xffffffff
        li      a2, 0xffffffff
        and     a3, a1, a2
        EXPECT  a3, 0xffffffff, 196
        li      a1, 0xffffffff
        li      a2, 0xfffffffe
        and     a3, a1, a2
        EXPECT  a3, 0xfffffffe, 197
        li      a1, 0x80000000
        li      a2, 0x00000002
        and     a3, a1, a2
        EXPECT  a3, 0x00000000, 198
        li      a1, 0x80000000
        li      a2, 0x7fffffff
        and     a3, a1, a2
        EXPECT  a3, 0x00000000, 199
        li      a1, 0x7fffffff
        li      a2, 0x00000001
        and     a3, a1, a2
        EXPECT  a3, 0x00000001, 200
        li      a1, 0x7fffffff
        li      a2, 0x80000000
        and     a3, a1, a2
        EXPECT  a3, 0x00000000, 201
        li      a1, 0xfffffffe
        li      a2, 0x00000000
        and     a3, a1, a2
        EXPECT  a3, 0x00000000, 202
        li      a1, 0xfffffffe
        li      a2, 0xffffffff
        and     a3, a1, a2
        EXPECT  a3, 0xfffffffe, 203
        li      a1, 0xfffffffe
        li      a2, 0xfffffffe
        and     a3, a1, a2
        EXPECT  a3, 0xfffffffe, 204
        li      a1, 0xa6a3a450
        li      a2, 0x0c5c7fd0
        and     a3, a1, a2
        EXPECT  a3, 0x04002450, 205
        li      a1, 0x5d9dc9f8
        li      a2, 0x9531985d
        and     a3, a1, a2
        EXPECT  a3, 0x15118858, 206
# mul
        li      a1, 0x00000000
        li      a2, 0x00000000
        mul     a3, a1, a2
        EXPECT  a3, 0x00000000, 207
        li      a1, 0x00000000
        li      a2, 0x00000001
        mul     a3, a1, a2
        EXPECT  a3, 0x00000000, 208
        li      a1, 0x00000000
        li      a2, 0x00000002
        mul     a3, a1, a2
        EXPECT  a3, 0x00000000, 209
        li      a1, 0x00000000
        li      a2, 0xffffffff
        mul     a3, a1, a2
        EXPECT  a3, 0x00000000, 210
        li      a1, 0x00000000
        li      a2, 0x80000000
        mul     a3, a1, a2
        EXPECT  a3, 0x00000000, 211
        li      a1, 0x00000000
        li      a2, 0x7fffffff
        mul     a3, a1, a2
        EXPECT  a3, 0x00000000, 212
        li      a1, 0x00000000
        li      a2, 0xfffffffe
        mul     a3, a1, a2
        EXPECT  a3, 0x00000000, 213
        li      a1, 0x00000001
        li      a2, 0x00000000
        mul     a3, a1, a2
        EXPECT  a3, 0x00000000, 214
        li      a1, 0x00000001
        li      a2, 0x00000001
        mul     a3, a1, a2
        EXPECT  a3, 0x00000001, 215
        li      a1, 0x00000001
        li      a2, 0x00000002
        mul     a3, a1, a2
        EXPECT  a3, 0x00000002, 216
        li      a1, 0x00000001
        li      a2, 0xffffffff
        mul     a3, a1, a2
        EXPECT  a3, 0xffffffff, 217
        li      a1, 0x00000001
        li      a2, 0x80000000
        mul     a3, a1, a2
        EXPECT  a3, 0x80000000, 218
        li      a1, 0x00000001
        li      a2, 0x7fffffff
        mul     a3, a1, a2
        EXPECT  a3, 0x7fffffff, 219
        li      a1, 0x00000001
        li      a2, 0xfffffffe
        mul     a3, a1, a2
        EXPECT  a3, 0xfffffffe, 220
        li      a1, 0x00000002
        li      a2, 0x00000000
        mul     a3, a1, a2
        EXPECT  a3, 0x00000000, 221
        li      a1, 0x00000002
        li      a2, 0x00000001
        mul     a3, a1, a2
        EXPECT  a3, 0x00000002, 222
        li      a1, 0x00000002
        li      a2, 0x00000002
        mul     a3, a1, a2
        EXPECT  a3, 0x00000004, 223
        li      a1, 0x00000002
        li      a2, 0xffffffff
        mul     a3, a1, a2
        EXPECT  a3, 0xfffffffe, 224
        li      a1, 0x00000002
        li      a2, 0x80000000
        mul     a3, a1, a2
        EXPECT  a3, 0x00000000, 225
        li      a1, 0x00000002
        li      a2, 0x7fffffff
        mul     a3, a1, a2
        EXPECT  a3, 0xfffffffe, 226
        li      a1, 0x00000002
        li      a2, 0xfffffffe
        mul     a3, a1, a2
        EXPECT  a3, 0xfffffffc, 227
        li      a1, 0xffffffff
        li      a2, 0x00000000
        mul     a3, a1, a2
        EXPECT  a3, 0x00000000, 228
        li      a1, 0xffffffff
        li      a2, 0x00000001
        mul     a3, a1, a2
        EXPECT  a3, 0xffffffff, 229
        li      a1, 0xffffffff
        li      a2, 0x00000002
        mul     a3, a1, a2
        EXPECT  a3, 0xfffffffe, 230
        li      a1, 0xffffffff
        li      a2, 0xffffffff
        mul     a3, a1, a2
        EXPECT  a3, 0x00000001, 231
        li      a1, 0xffffffff
        li      a2, 0x80000000
        mul     a3, a1, a2
        EXPECT  a3, 0x80000000, 232
        li      a1, 0xffffffff
        li      a2, 0x7fffffff
        mul     a3, a1, a2
        EXPECT  a3, 0x80000001, 233
        li      a1, 0xffffffff
        li      a2, 0xfffffffe
        mul     a3, a1, a2
        EXPECT  a3, 0x00000002, 234
        li      a1, 0x80000000
        li      a2, 0x00000000
        mul     a3, a1, a2
        EXPECT  a3, 0x00000000, 235
        li      a1, 0x80000000
        li      a2, 0x00000001
        mul     a3, a1, a2
        EXPECT  a3, 0x80000000, 236
        li      a1, 0x80000000
        li      a2, 0x00000002
        mul     a3, a1, a2
        EXPECT  a3, 0x00000000, 237
        li      a1, 0x80000000
        li      a2, 0xffffffff
        mul     a3, a1, a2
        EXPECT  a3, 0x80000000, 238
        li      a1, 0x80000000
        li      a2, 0x80000000
        mul     a3, a1, a2
        EXPECT  a3, 0x00000000, 239
        li      a1, 0x80000000
        li      a2, 0x7fffffff
        mul     a3, a1, a2
        EXPECT  a3, 0x80000000, 240
        li      a1, 0x80000000
        li      a2, 0xfffffffe
        mul     a3, a1, a2
        EXPECT  a3, 0x00000000, 241
        li      a1, 0x7fffffff
        li      a2, 0x00000000
        mul     a3, a1, a2
        EXPECT  a3, 0x00000000, 242
        li      a1, 0x7fffffff
        li      a2, 0x00000001
        mul     a3, a1, a2
        EXPECT  a3, 0x7fffffff, 243
        li      a1, 0x7fffffff
        li      a2, 0x00000002
        mul     a3, a1, a2
        EXPECT  a3, 0xfffffffe, 244
        li      a1, 0x7fffffff
        li      a2, 0xffffffff
        mul     a3, a1, a2
        EXPECT  a3, 0x80000001, 245
        li      a1, 0x7fffffff
        li      a2, 0x80000000
        mul     a3, a1, a2
        EXPECT  a3, 0x80000000, 246
        li      a1, 0x7fffffff
        li      a2, 0x7fffffff
        mul     a3, a1, a2
        EXPECT  a3, 0x00000001, 247
        li      a1, 0x7fffffff
        li      a2, 0xfffffffe
        mul     a3, a1, a2
        EXPECT  a3, 0x00000002, 248
        li      a1, 0xfffffffe
        li      a2, 0x00000000
        mul     a3, a1, a2
        EXPECT  a3, 0x00000000, 249
        li      a1, 0xfffffffe
        li      a2, 0x00000001
        mul     a3, a1, a2
        EXPECT  a3, 0xfffffffe, 250
        li      a1, 0xfffffffe
        li      a2, 0x00000002
        mul     a3, a1, a2
        EXPECT  a3, 0xfffffffc, 251
        li      a1, 0xfffffffe
        li      a2, 0xffffffff
        mul     a3, a1, a2
        EXPECT  a3, 0x00000002, 252
        li      a1, 0xfffffffe
        li      a2, 0x80000000
        mul     a3, a1, a2
        EXPECT  a3, 0x00000000, 253
        li      a1, 0xfffffffe
        li      a2, 0x7fffffff
        mul     a3, a1, a2
        EXPECT  a3, 0x00000002, 254
        li      a1, 0xfffffffe
        li      a2, 0xfffffffe
        mul     a3, a1, a2
        EXPECT  a3, 0x00000004, 255
        li      a1, 0x52e6b438
        li      a2, 0xf2a74de4
        mul     a3, a1, a2
        EXPECT  a3, 0xba3559e0, 256
        li      a1, 0x269e0d37
        li      a2, 0x6513270e
        mul     a3, a1, a2
        EXPECT  a3, 0xdebd1a02, 257
        li      a1, 0xa6a3a450
        li      a2, 0x0c5c7fd0
        mul     a3, a1, a2
        EXPECT  a3, 0x60393100, 258
        li      a1, 0x128b2f33
        li      a2, 0xd23f0824
        mul     a3, a1, a2
        EXPECT  a3, 0x68993b2c, 259
        li      a1, 0x892f902b
        li      a2, 0x1818e811
        mul     a3, a1, a2
        EXPECT  a3, 0xc2d78adb, 260
        li      a1, 0x5d9dc9f8
        li      a2, 0x9531985d
        mul     a3, a1, a2
        EXPECT  a3, 0xb2b59f18, 261
# mulh
        li      a1, 0x00000000
        li      a2, 0x00000000
        mulh    a3, a1, a2
        EXPECT  a3, 0x00000000, 262
        li      a1, 0x00000000
        li      a2, 0x00000001
        mulh    a3, a1, a2
        EXPECT  a3, 0x00000000, 263
        li      a1, 0x00000000
        li      a2, 0x00000002
        mulh    a3, a1, a2
        EXPECT  a3, 0x00000000, 264
        li      a1, 0x00000000
        li      a2, 0xffffffff
        mulh    a3, a1, a2
        EXPECT  a3, 0x00000000, 265
        li      a1, 0x00000000
        li      a2, 0x80000000
        mulh    a3, a1, a2
        EXPECT  a3, 0x00000000, 266
        li      a1, 0x00000000
        li      a2, 0x7fffffff
        mulh    a3, a1, a2
        EXPECT  a3, 0x00000000, 267
        li      a1, 0x00000000
        li      a2, 0xfffffffe
        mulh    a3, a1, a2
        EXPECT  a3, 0x00000000, 268
        li      a1, 0x00000001
        li      a2, 0x00000000
        mulh    a3, a1, a2
        EXPECT  a3, 0x00000000, 269
        li      a1, 0x00000001
        li      a2, 0x00000001
        mulh    a3, a1, a2
        EXPECT  a3, 0x00000000, 270
        li      a1, 0x00000001
        li      a2, 0x00000002
        mulh    a3, a1, a2
        EXPECT  a3, 0x00000000, 271
        li      a1, 0x00000001
        li      a2, 0xffffffff
        mulh    a3, a1, a2
        EXPECT  a3, 0xffffffff, 272
        li      a1, 0x00000001
        li      a2, 0x80000000
        mulh    a3, a1, a2
        EXPECT  a3, 0xffffffff, 273
        li      a1, 0x00000001
        li      a2, 0x7fffffff
        mulh    a3, a1, a2
        EXPECT  a3, 0x00000000, 274
        li      a1, 0x00000001
        li      a2, 0xfffffffe
        mulh    a3, a1, a2
        EXPECT  a3, 0xffffffff, 275
        li      a1, 0x00000002
        li      a2, 0x00000000
        mulh    a3, a1, a2
        EXPECT  a3, 0x00000000, 276
        li      a1, 0x00000002
        li      a2, 0x00000001
        mulh    a3, a1, a2
        EXPECT  a3, 0x00000000, 277
        li      a1, 0x00000002
        li      a2, 0x00000002
        mulh    a3, a1, a2
        EXPECT  a3, 0x00000000, 278
        li      a1, 0x00000002
        li      a2, 0xffffffff
        mulh    a3, a1, a2
        EXPECT  a3, 0xffffffff, 279
        li      a1, 0x00000002
        li      a2, 0x80000000
        mulh    a3, a1, a2
        EXPECT  a3, 0xffffffff, 280
        li      a1, 0x00000002
        li      a2, 0x7fffffff
        mulh    a3, a1, a2
        EXPECT  a3, 0x00000000, 281
        li      a1, 0x00000002
        li      a2, 0xfffffffe
        mulh    a3, a1, a2
        EXPECT  a3, 0xffffffff, 282
        li      a1, 0xffffffff
        li      a2, 0x00000000
        mulh    a3, a1, a2
        EXPECT  a3, 0x00000000, 283
        li      a1, 0xffffffff
        li      a2, 0x00000001
        mulh    a3, a1, a2
        EXPECT  a3, 0xffffffff, 284
        li      a1, 0xffffffff
        li      a2, 0x00000002
        mulh    a3, a1, a2
        EXPECT  a3, 0xffffffff, 285
        li      a1, 0xffffffff
        li      a2, 0xffffffff
        mulh    a3, a1, a2
        EXPECT  a3, 0x00000000, 286
        li      a1, 0xffffffff
        li      a2, 0x80000000
        mulh    a3, a1, a2
        EXPECT  a3, 0x00000000, 287
        li      a1, 0xffffffff
        li      a2, 0x7fffffff
        mulh    a3, a1, a2
        EXPECT  a3, 0xffffffff, 288
        li      a1, 0xffffffff
        li      a2, 0xfffffffe
        mulh    a3, a1, a2
        EXPECT  a3, 0x00000000, 289
        li      a1, 0x80000000
        li      a2, 0x00000000
        mulh    a3, a1, a2
        EXPECT  a3, 0x00000000, 290
        li      a1, 0x80000000
        li      a2, 0x00000001
        mulh    a3, a1, a2
        EXPECT  a3, 0xffffffff, 291
        li      a1, 0x80000000
        li      a2, 0x00000002
        mulh    a3, a1, a2
        EXPECT  a3, 0xffffffff, 292
        li      a1, 0x80000000
        li      a2, 0xffffffff
        mulh    a3, a1, a2
        EXPECT  a3, 0x00000000, 293
        li      a1, 0x80000000
        li      a2, 0x80000000
        mulh    a3, a1, a2
        EXPECT  a3, 0x40000000, 294
        li      a1, 0x80000000
        li      a2, 0x7fffffff
        mulh    a3, a1, a2
        EXPECT  a3, 0xc0000000, 295
        li      a1, 0x80000000
        li      a2, 0xfffffffe
        mulh    a3, a1, a2
        EXPECT  a3, 0x00000001, 296
        li      a1, 0x7fffffff
        li      a2, 0x00000000
        mulh    a3, a1, a2
        EXPECT  a3, 0x00000000, 297
        li      a1, 0x7fffffff
        li      a2, 0x00000001
        mulh    a3, a1, a2
        EXPECT  a3, 0x00000000, 298
        li      a1, 0x7fffffff
        li      a2, 0x00000002
        mulh    a3, a1, a2
        EXPECT  a3, 0x00000000, 299
        li      a1, 0x7fffffff
        li      a2, 0xffffffff
        mulh    a3, a1, a2
        EXPECT  a3, 0xffffffff, 300
        li      a1, 0x7fffffff
        li      a2, 0x80000000
        mulh    a3, a1, a2
        EXPECT  a3, 0xc0000000, 301
        li      a1, 0x7fffffff
        li      a2, 0x7fffffff
        mulh    a3, a1, a2
        EXPECT  a3, 0x3fffffff, 302
        li      a1, 0x7fffffff
        li      a2, 0xfffffffe
        mulh    a3, a1, a2
        EXPECT  a3, 0xffffffff, 303
        li      a1, 0xfffffffe
        li      a2, 0x00000000
        mulh    a3, a1, a2
        EXPECT  a3, 0x00000000, 304
        li      a1, 0xfffffffe
        li      a2, 0x00000001
        mulh    a3, a1, a2
        EXPECT  a3, 0xffffffff, 305
        li      a1, 0xfffffffe
        li      a2, 0x00000002
        mulh    a3, a1, a2
        EXPECT  a3, 0xffffffff, 306
        li      a1, 0xfffffffe
        li      a2, 0xffffffff
        mulh    a3, a1, a2
        EXPECT  a3, 0x00000000, 307
        li      a1, 0xfffffffe
        li      a2, 0x80000000
        mulh    a3, a1, a2
        EXPECT  a3, 0x00000001, 308
        li      a1, 0xfffffffe
        li      a2, 0x7fffffff
        mulh    a3, a1, a2
        EXPECT  a3, 0xffffffff, 309
        li      a1, 0xfffffffe
        li      a2, 0xfffffffe
        mulh    a3, a1, a2
        EXPECT  a3, 0x00000000, 310
        li      a1, 0x52e6b438
        li      a2, 0xf2a74de4
        mulh    a3, a1, a2
        EXPECT  a3, 0xfbad8fdd, 311
        li      a1, 0x269e0d37
        li      a2, 0x6513270e
        mulh    a3, a1, a2
        EXPECT  a3, 0x0f3f3ed5, 312
        li      a1, 0xa6a3a450
        li      a2, 0x0c5c7fd0
        mulh    a3, a1, a2
        EXPECT  a3, 0xfbaf61e5, 313
        li      a1, 0x128b2f33
        li      a2, 0xd23f0824
        mulh    a3, a1, a2
        EXPECT  a3, 0xfcaf8e5c, 314
        li      a1, 0x892f902b
        li      a2, 0x1818e811
        mulh    a3, a1, a2
        EXPECT  a3, 0xf4d0e644, 315
        li      a1, 0x5d9dc9f8
        li      a2, 0x9531985d
        mulh    a3, a1, a2
        EXPECT  a3, 0xd8f12f80, 316
# mulhsu
        li      a1, 0x00000000
        li      a2, 0x00000000
        mulhsu  a3, a1, a2
        EXPECT  a3, 0x00000000, 317
        li      a1, 0x00000000
        li      a2, 0x00000001
        mulhsu  a3, a1, a2
        EXPECT  a3, 0x00000000, 318
        li      a1, 0x00000000
        li      a2, 0x00000002
        mulhsu  a3, a1, a2
        EXPECT  a3, 0x00000000, 319
        li      a1, 0x00000000
        li      a2, 0xffffffff
        mulhsu  a3, a1, a2
        EXPECT  a3, 0x00000000, 320
        li      a1, 0x00000000
        li      a2, 0x80000000
        mulhsu  a3, a1, a2
        EXPECT  a3, 0x00000000, 321
        li      a1, 0x00000000
        li      a2, 0x7fffffff
        mulhsu  a3, a1, a2
        EXPECT  a3, 0x00000000, 322
        li      a1, 0x00000000
        li      a2, 0xfffffffe
        mulhsu  a3, a1, a2
        EXPECT  a3, 0x00000000, 323
        li      a1, 0x00000001
        li      a2, 0x00000000
        mulhsu  a3, a1, a2
        EXPECT  a3, 0x00000000, 324
        li      a1, 0x00000001
        li      a2, 0x00000001
        mulhsu  a3, a1, a2
        EXPECT  a3, 0x00000000, 325
        li      a1, 0x00000001
        li      a2, 0x00000002
        mulhsu  a3, a1, a2
        EXPECT  a3, 0x00000000, 326
        li      a1, 0x00000001
        li      a2, 0xffffffff
        mulhsu  a3, a1, a2
        EXPECT  a3, 0x00000000, 327
        li      a1, 0x00000001
        li      a2, 0x80000000
        mulhsu  a3, a1, a2
        EXPECT  a3, 0x00000000, 328
        li      a1, 0x00000001
        li      a2, 0x7fffffff
        mulhsu  a3, a1, a2
        EXPECT  a3, 0x00000000, 329
        li      a1, 0x00000001
        li      a2, 0xfffffffe
        mulhsu  a3, a1, a2
        EXPECT  a3, 0x00000000, 330
        li      a1, 0x00000002
        li      a2, 0x00000000
        mulhsu  a3, a1, a2
        EXPECT  a3, 0x00000000, 331
        li      a1, 0x00000002
        li      a2, 0x00000001
        mulhsu  a3, a1, a2
        EXPECT  a3, 0x00000000, 332
        li      a1, 0x00000002
        li      a2, 0x00000002
        mulhsu  a3, a1, a2
        EXPECT  a3, 0x00000000, 333
        li      a1, 0x00000002
        li      a2, 0xffffffff
        mulhsu  a3, a1, a2
        EXPECT  a3, 0x00000001, 334
        li      a1, 0x00000002
        li      a2, 0x80000000
        mulhsu  a3, a1, a2
        EXPECT  a3, 0x00000001, 335
        li      a1, 0x00000002
        li      a2, 0x7fffffff
        mulhsu  a3, a1, a2
        EXPECT  a3, 0x00000000, 336
        li      a1, 0x00000002
        li      a2, 0xfffffffe
        mulhsu  a3, a1, a2
        EXPECT  a3, 0x00000001, 337
        li      a1, 0xffffffff
        li      a2, 0x00000000
        mulhsu  a3, a1, a2
        EXPECT  a3, 0x00000000, 338
        li      a1, 0xffffffff
        li      a2, 0x00000001
        mulhsu  a3, a1, a2
        EXPECT  a3, 0xffffffff, 339
        li      a1, 0xffffffff
        li      a2, 0x00000002
        mulhsu  a3, a1, a2
        EXPECT  a3, 0xffffffff, 340
        li      a1, 0xffffffff
        li      a2, 0xffffffff
        mulhsu  a3, a1, a2
        EXPECT  a3, 0xffffffff, 341
        li      a1, 0xffffffff
        li      a2, 0x80000000
        mulhsu  a3, a1, a2
        EXPECT  a3, 0xffffffff, 342
        li      a1, 0xffffffff
        li      a2, 0x7fffffff
        mulhsu  a3, a1, a2
        EXPECT  a3, 0xffffffff, 343
        li      a1, 0xffffffff
        li      a2, 0xfffffffe
        mulhsu  a3, a1, a2
        EXPECT  a3, 0xffffffff, 344
        li      a1, 0x80000000
        li      a2, 0x00000000
        mulhsu  a3, a1, a2
        EXPECT  a3, 0x00000000, 345
        li      a1, 0x80000000
        li      a2, 0x00000001
        mulhsu  a3, a1, a2
        EXPECT  a3, 0xffffffff, 346
        li      a1, 0x80000000
        li      a2, 0x00000002
        mulhsu  a3, a1, a2
        EXPECT  a3, 0xffffffff, 347
        li      a1, 0x80000000
        li      a2, 0xffffffff
        mulhsu  a3, a1, a2
        EXPECT  a3, 0x80000000, 348
        li      a1, 0x80000000
        li      a2, 0x80000000
        mulhsu  a3, a1, a2
        EXPECT  a3, 0xc0000000, 349
        li      a1, 0x80000000
        li      a2, 0x7fffffff
        mulhsu  a3, a1, a2
        EXPECT  a3, 0xc0000000, 350
        li      a1, 0x80000000
        li      a2, 0xfffffffe
        mulhsu  a3, a1, a2
        EXPECT  a3, 0x80000001, 351
        li      a1, 0x7fffffff
        li      a2, 0x00000000
        mulhsu  a3, a1, a2
        EXPECT  a3, 0x00000000, 352
        li      a1, 0x7fffffff
        li      a2, 0x00000001
        mulhsu  a3, a1, a2
        EXPECT  a3, 0x00000000, 353
        li      a1, 0x7fffffff
        li      a2, 0x00000002
        mulhsu  a3, a1, a2
        EXPECT  a3, 0x00000000, 354
        li      a1, 0x7fffffff
        li      a2, 0xffffffff
        mulhsu  a3, a1, a2
        EXPECT  a3, 0x7ffffffe, 355
        li      a1, 0x7fffffff
        li      a2, 0x80000000
        mulhsu  a3, a1, a2
        EXPECT  a3, 0x3fffffff, 356
        li      a1, 0x7fffffff
        li      a2, 0x7fffffff
        mulhsu  a3, a1, a2
        EXPECT  a3, 0x3fffffff, 357
        li      a1, 0x7fffffff
        li      a2, 0xfffffffe
        mulhsu  a3, a1, a2
        EXPECT  a3, 0x7ffffffe, 358
        li      a1, 0xfffffffe
        li      a2, 0x00000000
        mulhsu  a3, a1, a2
        EXPECT  a3, 0x00000000, 359
        li      a1, 0xfffffffe
        li      a2, 0x00000001
        mulhsu  a3, a1, a2
        EXPECT  a3, 0xffffffff, 360
        li      a1, 0xfffffffe
        li      a2, 0x00000002
        mulhsu  a3, a1, a2
        EXPECT  a3, 0xffffffff, 361
        li      a1, 0xfffffffe
        li      a2, 0xffffffff
        mulhsu  a3, a1, a2
        EXPECT  a3, 0xfffffffe, 362
        li      a1, 0xfffffffe
        li      a2, 0x80000000
        mulhsu  a3, a1, a2
        EXPECT  a3, 0xffffffff, 363
        li      a1, 0xfffffffe
        li      a2, 0x7fffffff
        mulhsu  a3, a1, a2
        EXPECT  a3, 0xffffffff, 364
        li      a1, 0xfffffffe
        li      a2, 0xfffffffe
        mulhsu  a3, a1, a2
        EXPECT  a3, 0xfffffffe, 365
        li      a1, 0x52e6b438
        li      a2, 0xf2a74de4
        mulhsu  a3, a1, a2
        EXPECT  a3, 0x4e944415, 366
        li      a1, 0x269e0d37
        li      a2, 0x6513270e
        mulhsu  a3, a1, a2
        EXPECT  a3, 0x0f3f3ed5, 367
        li      a1, 0xa6a3a450
        li      a2, 0x0c5c7fd0
        mulhsu  a3, a1, a2
        EXPECT  a3, 0xfbaf61e5, 368
        li      a1, 0x128b2f33
        li      a2, 0xd23f0824
        mulhsu  a3, a1, a2
        EXPECT  a3, 0x0f3abd8f, 369
        li      a1, 0x892f902b
        li      a2, 0x1818e811
        mulhsu  a3, a1, a2
        EXPECT  a3, 0xf4d0e644, 370
        li      a1, 0x5d9dc9f8
        li      a2, 0x9531985d
        mulhsu  a3, a1, a2
        EXPECT  a3, 0x368ef978, 371
# mulhu
        li      a1, 0x00000000
        li      a2, 0x00000000
        mulhu   a3, a1, a2
        EXPECT  a3, 0x00000000, 372
        li      a1, 0x00000000
        li      a2, 0x00000001
        mulhu   a3, a1, a2
        EXPECT  a3, 0x00000000, 373
        li      a1, 0x00000000
        li      a2, 0x00000002
        mulhu   a3, a1, a2
        EXPECT  a3, 0x00000000, 374
        li      a1, 0x00000000
        li      a2, 0xffffffff
        mulhu   a3, a1, a2
        EXPECT  a3, 0x00000000, 375
        li      a1, 0x00000000
        li      a2, 0x80000000
        mulhu   a3, a1, a2
        EXPECT  a3, 0x00000000, 376
        li      a1, 0x00000000
        li      a2, 0x7fffffff
        mulhu   a3, a1, a2
        EXPECT  a3, 0x00000000, 377
        li      a1, 0x00000000
        li      a2, 0xfffffffe
        mulhu   a3, a1, a2
        EXPECT  a3, 0x00000000, 378
        li      a1, 0x00000001
        li      a2, 0x00000000
        mulhu   a3, a1, a2
        EXPECT  a3, 0x00000000, 379
        li      a1, 0x00000001
        li      a2, 0x00000001
        mulhu   a3, a1, a2
        EXPECT  a3, 0x00000000, 380
        li      a1, 0x00000001
        li      a2, 0x00000002
        mulhu   a3, a1, a2
        EXPECT  a3, 0x00000000, 381
        li      a1, 0x00000001
        li      a2, 0xffffffff
        mulhu   a3, a1, a2
        EXPECT  a3, 0x00000000, 382
        li      a1, 0x00000001
        li      a2, 0x80000000
        mulhu   a3, a1, a2
        EXPECT  a3, 0x00000000, 383
        li      a1, 0x00000001
        li      a2, 0x7fffffff
        mulhu   a3, a1, a2
        EXPECT  a3, 0x00000000, 384
        li      a1, 0x00000001
        li      a2, 0xfffffffe
        mulhu   a3, a1, a2
        EXPECT  a3, 0x00000000, 385
        li      a1, 0x00000002
        li      a2, 0x00000000
        mulhu   a3, a1, a2
        EXPECT  a3, 0x00000000, 386
        li      a1, 0x00000002
        li      a2, 0x00000001
        mulhu   a3, a1, a2
        EXPECT  a3, 0x00000000, 387
        li      a1, 0x00000002
        li      a2, 0x00000002
        mulhu   a3, a1, a2
        EXPECT  a3, 0x00000000, 388
        li      a1, 0x00000002
        li      a2, 0xffffffff
        mulhu   a3, a1, a2
        EXPECT  a3, 0x00000001, 389
        li      a1, 0x00000002
        li      a2, 0x80000000
        mulhu   a3, a1, a2
        EXPECT  a3, 0x00000001, 390
        li      a1, 0x00000002
        li      a2, 0x7fffffff
        mulhu   a3, a1, a2
        EXPECT  a3, 0x00000000, 391
        li      a1, 0x00000002
        li      a2, 0xfffffffe
        mulhu   a3, a1, a2
        EXPECT  a3, 0x00000001, 392
        li      a1, 0xffffffff
        li      a2, 0x00000000
        mulhu   a3, a1, a2
        EXPECT  a3, 0x00000000, 393
        li      a1, 0xffffffff
        li      a2, 0x00000001
        mulhu   a3, a1, a2
        EXPECT  a3, 0x00000000, 394
        li      a1, 0xffffffff
        li      a2, 0x00000002
        mulhu   a3, a1, a2
        EXPECT  a3, 0x00000001, 395
        li      a1, 0xffffffff
        li      a2, 0xffffffff
        mulhu   a3, a1, a2
        EXPECT  a3, 0xfffffffe, 396
        li      a1, 0xffffffff
        li      a2, 0x80000000
        mulhu   a3, a1, a2
        EXPECT  a3, 0x7fffffff, 397
        li      a1, 0xffffffff
        li      a2, 0x7fffffff
        mulhu   a3, a1, a2
        EXPECT  a3, 0x7ffffffe, 398
        li      a1, 0xffffffff
        li      a2, 0xfffffffe
        mulhu   a3, a1, a2
        EXPECT  a3, 0xfffffffd, 399
        li      a1, 0x80000000
        li      a2, 0x00000000
        mulhu   a3, a1, a2
        EXPECT  a3, 0x00000000, 400
        li      a1, 0x80000000
        li      a2, 0x00000001
        mulhu   a3, a1, a2
        EXPECT  a3, 0x00000000, 401
        li      a1, 0x80000000
        li      a2, 0x00000002
        mulhu   a3, a1, a2
        EXPECT  a3, 0x00000001, 402
        li      a1, 0x80000000
        li      a2, 0xffffffff
        mulhu   a3, a1, a2
        EXPECT  a3, 0x7fffffff, 403
        li      a1, 0x80000000
        li      a2, 0x80000000
        mulhu   a3, a1, a2
        EXPECT  a3, 0x40000000, 404
        li      a1, 0x80000000
        li      a2, 0x7fffffff
        mulhu   a3, a1, a2
        EXPECT  a3, 0x3fffffff, 405
        li      a1, 0x80000000
        li      a2, 0xfffffffe
        mulhu   a3, a1, a2
        EXPECT  a3, 0x7fffffff, 406
        li      a1, 0x7fffffff
        li      a2, 0x00000000
        mulhu   a3, a1, a2
        EXPECT  a3, 0x00000000, 407
        li      a1, 0x7fffffff
        li      a2, 0x00000001
        mulhu   a3, a1, a2
        EXPECT  a3, 0x00000000, 408
        li      a1, 0x7fffffff
        li      a2, 0x00000002
        mulhu   a3, a1, a2
        EXPECT  a3, 0x00000000, 409
        li      a1, 0x7fffffff
        li      a2, 0xffffffff
        mulhu   a3, a1, a2
        EXPECT  a3, 0x7ffffffe, 410
        li      a1, 0x7fffffff
        li      a2, 0x80000000
        mulhu   a3, a1, a2
        EXPECT  a3, 0x3fffffff, 411
        li      a1, 0x7fffffff
        li      a2, 0x7fffffff
        mulhu   a3, a1, a2
        EXPECT  a3, 0x3fffffff, 412
        li      a1, 0x7fffffff
        li      a2, 0xfffffffe
        mulhu   a3, a1, a2
        EXPECT  a3, 0x7ffffffe, 413
        li      a1, 0xfffffffe
        li      a2, 0x00000000
        mulhu   a3, a1, a2
        EXPECT  a3, 0x00000000, 414
        li      a1, 0xfffffffe
        li      a2, 0x00000001
        mulhu   a3, a1, a2
        EXPECT  a3, 0x00000000, 415
        li      a1, 0xfffffffe
        li      a2, 0x00000002
        mulhu   a3, a1, a2
        EXPECT  a3, 0x00000001, 416
        li      a1, 0xfffffffe
        li      a2, 0xffffffff
        mulhu   a3, a1, a2
        EXPECT  a3, 0xfffffffd, 417
        li      a1, 0xfffffffe
        li      a2, 0x80000000
        mulhu   a3, a1, a2
        EXPECT  a3, 0x7fffffff, 418
        li      a1, 0xfffffffe
        li      a2, 0x7fffffff
        mulhu   a3, a1, a2
        EXPECT  a3, 0x7ffffffe, 419
        li      a1, 0xfffffffe
        li      a2, 0xfffffffe
        mulhu   a3, a1, a2
        EXPECT  a3, 0xfffffffc, 420
        li      a1, 0x52e6b438
        li      a2, 0xf2a74de4
        mulhu   a3, a1, a2
        EXPECT  a3, 0x4e944415, 421
        li      a1, 0x269e0d37
        li      a2, 0x6513270e
        mulhu   a3, a1, a2
        EXPECT  a3, 0x0f3f3ed5, 422
        li      a1, 0xa6a3a450
        li      a2, 0x0c5c7fd0
        mulhu   a3, a1, a2
        EXPECT  a3, 0x080be1b5, 423
        li      a1, 0x128b2f33
        li      a2, 0xd23f0824
        mulhu   a3, a1, a2
        EXPECT  a3, 0x0f3abd8f, 424
        li      a1, 0x892f902b
        li      a2, 0x1818e811
        mulhu   a3, a1, a2
        EXPECT  a3, 0x0ce9ce55, 425
        li      a1, 0x5d9dc9f8
        li      a2, 0x9531985d
        mulhu   a3, a1, a2
        EXPECT  a3, 0x368ef978, 426
# div
        li      a1, 0x00000000
        li      a2, 0x00000000
        div     a3, a1, a2
        EXPECT  a3, 0xffffffff, 427
        li      a1, 0x00000000
        li      a2, 0x00000001
        div     a3, a1, a2
        EXPECT  a3, 0x00000000, 428
        li      a1, 0x00000000
        li      a2, 0x00000002
        div     a3, a1, a2
        EXPECT  a3, 0x00000000, 429
        li      a1, 0x00000000
        li      a2, 0xffffffff
        div     a3, a1, a2
        EXPECT  a3, 0x00000000, 430
        li      a1, 0x00000000
        li      a2, 0x80000000
        div     a3, a1, a2
        EXPECT  a3, 0x00000000, 431
        li      a1, 0x00000000
        li      a2, 0x7fffffff
        div     a3, a1, a2
        EXPECT  a3, 0x00000000, 432
        li      a1, 0x00000000
        li      a2, 0xfffffffe
        div     a3, a1, a2
        EXPECT  a3, 0x00000000, 433
        li      a1, 0x00000001
        li      a2, 0x00000000
        div     a3, a1, a2
        EXPECT  a3, 0xffffffff, 434
        li      a1, 0x00000001
        li      a2, 0x00000001
        div     a3, a1, a2
        EXPECT  a3, 0x00000001, 435
        li      a1, 0x00000001
        li      a2, 0x00000002
        div     a3, a1, a2
        EXPECT  a3, 0x00000000, 436
        li      a1, 0x00000001
        li      a2, 0xffffffff
        div     a3, a1, a2
        EXPECT  a3, 0xffffffff, 437
        li      a1, 0x00000001
        li      a2, 0x80000000
        div     a3, a1, a2
        EXPECT  a3, 0x00000000, 438
        li      a1, 0x00000001
        li      a2, 0x7fffffff
        div     a3, a1, a2
        EXPECT  a3, 0x00000000, 439
        li      a1, 0x00000001
        li      a2, 0xfffffffe
        div     a3, a1, a2
        EXPECT  a3, 0x00000000, 440
        li      a1, 0x00000002
        li      a2, 0x00000000
        div     a3, a1, a2
        EXPECT  a3, 0xffffffff, 441
        li      a1, 0x00000002
        li      a2, 0x00000001
        div     a3, a1, a2
        EXPECT  a3, 0x00000002, 442
        li      a1, 0x00000002
        li      a2, 0x00000002
        div     a3, a1, a2
        EXPECT  a3, 0x00000001, 443
        li      a1, 0x00000002
        li      a2, 0xffffffff
        div     a3, a1, a2
        EXPECT  a3, 0xfffffffe, 444
        li      a1, 0x00000002
        li      a2, 0x80000000
        div     a3, a1, a2
        EXPECT  a3, 0x00000000, 445
        li      a1, 0x00000002
        li      a2, 0x7fffffff
        div     a3, a1, a2
        EXPECT  a3, 0x00000000, 446
        li      a1, 0x00000002
        li      a2, 0xfffffffe
        div     a3, a1, a2
        EXPECT  a3, 0xffffffff, 447
        li      a1, 0xffffffff
        li      a2, 0x00000000
        div     a3, a1, a2
        EXPECT  a3, 0xffffffff, 448
        li      a1, 0xffffffff
        li      a2, 0x00000001
        div     a3, a1, a2
        EXPECT  a3, 0xffffffff, 449
        li      a1, 0xffffffff
        li      a2, 0x00000002
        div     a3, a1, a2
        EXPECT  a3, 0x00000000, 450
        li      a1, 0xffffffff
        li      a2, 0xffffffff
        div     a3, a1, a2
        EXPECT  a3, 0x00000001, 451
        li      a1, 0xffffffff
        li      a2, 0x80000000
        div     a3, a1, a2
        EXPECT  a3, 0x00000000, 452
        li      a1, 0xffffffff
        li      a2, 0x7fffffff
        div     a3, a1, a2
        EXPECT  a3, 0x00000000, 453
        li      a1, 0xffffffff
        li      a2, 0xfffffffe
        div     a3, a1, a2
        EXPECT  a3, 0x00000000, 454
        li      a1, 0x80000000
        li      a2, 0x00000000
        div     a3, a1, a2
        EXPECT  a3, 0xffffffff, 455
        li      a1, 0x80000000
        li      a2, 0x00000001
        div     a3, a1, a2
        EXPECT  a3, 0x80000000, 456
        li      a1, 0x80000000
        li      a2, 0x00000002
        div     a3, a1, a2
        EXPECT  a3, 0xc0000000, 457
        li      a1, 0x80000000
        li      a2, 0xffffffff
        div     a3, a1, a2
        EXPECT  a3, 0x80000000, 458
        li      a1, 0x80000000
        li      a2, 0x80000000
        div     a3, a1, a2
        EXPECT  a3, 0x00000001, 459
        li      a1, 0x80000000
        li      a2, 0x7fffffff
        div     a3, a1, a2
        EXPECT  a3, 0xffffffff, 460
        li      a1, 0x80000000
        li      a2, 0xfffffffe
        div     a3, a1, a2
        EXPECT  a3, 0x40000000, 461
        li      a1, 0x7fffffff
        li      a2, 0x00000000
        div     a3, a1, a2
        EXPECT  a3, 0xffffffff, 462
        li      a1, 0x7fffffff
        li      a2, 0x00000001
        div     a3, a1, a2
        EXPECT  a3, 0x7fffffff, 463
        li      a1, 0x7fffffff
        li      a2, 0x00000002
        div     a3, a1, a2
        EXPECT  a3, 0x3fffffff, 464
        li      a1, 0x7fffffff
        li      a2, 0xffffffff
        div     a3, a1, a2
        EXPECT  a3, 0x80000001, 465
        li      a1, 0x7fffffff
        li      a2, 0x80000000
        div     a3, a1, a2
        EXPECT  a3, 0x00000000, 466
        li      a1, 0x7fffffff
        li      a2, 0x7fffffff
        div     a3, a1, a2
        EXPECT  a3, 0x00000001, 467
        li      a1, 0x7fffffff
        li      a2, 0xfffffffe
        div     a3, a1, a2
        EXPECT  a3, 0xc0000001, 468
        li      a1, 0xfffffffe
        li      a2, 0x00000000
        div     a3, a1, a2
        EXPECT  a3, 0xffffffff, 469
        li      a1, 0xfffffffe
        li      a2, 0x00000001
        div     a3, a1, a2
        EXPECT  a3, 0xfffffffe, 470
        li      a1, 0xfffffffe
        li      a2, 0x00000002
        div     a3, a1, a2
        EXPECT  a3, 0xffffffff, 471
        li      a1, 0xfffffffe
        li      a2, 0xffffffff
        div     a3, a1, a2
        EXPECT  a3, 0x00000002, 472
        li      a1, 0xfffffffe
        li      a2, 0x80000000
        div     a3, a1, a2
        EXPECT  a3, 0x00000000, 473
        li      a1, 0xfffffffe
        li      a2, 0x7fffffff
        div     a3, a1, a2
        EXPECT  a3, 0x00000000, 474
        li      a1, 0xfffffffe
        li      a2, 0xfffffffe
        div     a3, a1, a2
        EXPECT  a3, 0x00000001, 475
        li      a1, 0x52e6b438
        li      a2, 0xf2a74de4
        div     a3, a1, a2
        EXPECT  a3, 0xfffffffa, 476
        li      a1, 0x269e0d37
        li      a2, 0x6513270e
        div     a3, a1, a2
        EXPECT  a3, 0x00000000, 477
        li      a1, 0xa6a3a450
        li      a2, 0x0c5c7fd0
        div     a3, a1, a2
        EXPECT  a3, 0xfffffff9, 478
        li      a1, 0x128b2f33
        li      a2, 0xd23f0824
        div     a3, a1, a2
        EXPECT  a3, 0x00000000, 479
        li      a1, 0x892f902b
        li      a2, 0x1818e811
        div     a3, a1, a2
        EXPECT  a3, 0xfffffffc, 480
        li      a1, 0x5d9dc9f8
        li      a2, 0x9531985d
        div     a3, a1, a2
        EXPECT  a3, 0x00000000, 481
# divu
        li      a1, 0x00000000
        li      a2, 0x00000000
        divu    a3, a1, a2
        EXPECT  a3, 0xffffffff, 482
        li      a1, 0x00000000
        li      a2, 0x00000001
        divu    a3, a1, a2
        EXPECT  a3, 0x00000000, 483
        li      a1, 0x00000000
        li      a2, 0x00000002
        divu    a3, a1, a2
        EXPECT  a3, 0x00000000, 484
        li      a1, 0x00000000
        li      a2, 0xffffffff
        divu    a3, a1, a2
        EXPECT  a3, 0x00000000, 485
        li      a1, 0x00000000
        li      a2, 0x80000000
        divu    a3, a1, a2
        EXPECT  a3, 0x00000000, 486
        li      a1, 0x00000000
        li      a2, 0x7fffffff
        divu    a3, a1, a2
        EXPECT  a3, 0x00000000, 487
        li      a1, 0x00000000
        li      a2, 0xfffffffe
        divu    a3, a1, a2
        EXPECT  a3, 0x00000000, 488
        li      a1, 0x00000001
        li      a2, 0x00000000
        divu    a3, a1, a2
        EXPECT  a3, 0xffffffff, 489
        li      a1, 0x00000001
        li      a2, 0x00000001
        divu    a3, a1, a2
        EXPECT  a3, 0x00000001, 490
        li      a1, 0x00000001
        li      a2, 0x00000002
        divu    a3, a1, a2
        EXPECT  a3, 0x00000000, 491
        li      a1, 0x00000001
        li      a2, 0xffffffff
        divu    a3, a1, a2
        EXPECT  a3, 0x00000000, 492
        li      a1, 0x00000001
        li      a2, 0x80000000
        divu    a3, a1, a2
        EXPECT  a3, 0x00000000, 493
        li      a1, 0x00000001
        li      a2, 0x7fffffff
        divu    a3, a1, a2
        EXPECT  a3, 0x00000000, 494
        li      a1, 0x00000001
        li      a2, 0xfffffffe
        divu    a3, a1, a2
        EXPECT  a3, 0x00000000, 495
        li      a1, 0x00000002
        li      a2, 0x00000000
        divu    a3, a1, a2
        EXPECT  a3, 0xffffffff, 496
        li      a1, 0x00000002
        li      a2, 0x00000001
        divu    a3, a1, a2
        EXPECT  a3, 0x00000002, 497
        li      a1, 0x00000002
        li      a2, 0x00000002
        divu    a3, a1, a2
        EXPECT  a3, 0x00000001, 498
        li      a1, 0x00000002
        li      a2, 0xffffffff
        divu    a3, a1, a2
        EXPECT  a3, 0x00000000, 499
        li      a1, 0x00000002
        li      a2, 0x80000000
        divu    a3, a1, a2
        EXPECT  a3, 0x00000000, 500
        li      a1, 0x00000002
        li      a2, 0x7fffffff
        divu    a3, a1, a2
        EXPECT  a3, 0x00000000, 501
        li      a1, 0x00000002
        li      a2, 0xfffffffe
        divu    a3, a1, a2
        EXPECT  a3, 0x00000000, 502
        li      a1, 0xffffffff
        li      a2, 0x00000000
        divu    a3, a1, a2
        EXPECT  a3, 0xffffffff, 503
        li      a1, 0xffffffff
        li      a2, 0x00000001
        divu    a3, a1, a2
        EXPECT  a3, 0xffffffff, 504
        li      a1, 0xffffffff
        li      a2, 0x00000002
        divu    a3, a1, a2
        EXPECT  a3, 0x7fffffff, 505
        li      a1, 0xffffffff
        li      a2, 0xffffffff
        divu    a3, a1, a2
        EXPECT  a3, 0x00000001, 506
        li      a1, 0xffffffff
        li      a2, 0x80000000
        divu    a3, a1, a2
        EXPECT  a3, 0x00000001, 507
        li      a1, 0xffffffff
        li      a2, 0x7fffffff
        divu    a3, a1, a2
        EXPECT  a3, 0x00000002, 508
        li      a1, 0xffffffff
        li      a2, 0xfffffffe
        divu    a3, a1, a2
        EXPECT  a3, 0x00000001, 509
        li      a1, 0x80000000
        li      a2, 0x00000000
        divu    a3, a1, a2
        EXPECT  a3, 0xffffffff, 510
        li      a1, 0x80000000
        li      a2, 0x00000001
        divu    a3, a1, a2
        EXPECT  a3, 0x80000000, 511
        li      a1, 0x80000000
        li      a2, 0x00000002
        divu    a3, a1, a2
        EXPECT  a3, 0x40000000, 512
        li      a1, 0x80000000
        li      a2, 0xffffffff
        divu    a3, a1, a2
        EXPECT  a3, 0x00000000, 513
        li      a1, 0x80000000
        li      a2, 0x80000000
        divu    a3, a1, a2
        EXPECT  a3, 0x00000001, 514
        li      a1, 0x80000000
        li      a2, 0x7fffffff
        divu    a3, a1, a2
        EXPECT  a3, 0x00000001, 515
        li      a1, 0x80000000
        li      a2, 0xfffffffe
        divu    a3, a1, a2
        EXPECT  a3, 0x00000000, 516
        li      a1, 0x7fffffff
        li      a2, 0x00000000
        divu    a3, a1, a2
        EXPECT  a3, 0xffffffff, 517
        li      a1, 0x7fffffff
        li      a2, 0x00000001
        divu    a3, a1, a2
        EXPECT  a3, 0x7fffffff, 518
        li      a1, 0x7fffffff
        li      a2, 0x00000002
        divu    a3, a1, a2
        EXPECT  a3, 0x3fffffff, 519
        li      a1, 0x7fffffff
        li      a2, 0xffffffff
        divu    a3, a1, a2
        EXPECT  a3, 0x00000000, 520
        li      a1, 0x7fffffff
        li      a2, 0x80000000
        divu    a3, a1, a2
        EXPECT  a3, 0x00000000, 521
        li      a1, 0x7fffffff
        li      a2, 0x7fffffff
        divu    a3, a1, a2
        EXPECT  a3, 0x00000001, 522
        li      a1, 0x7fffffff
        li      a2, 0xfffffffe
        divu    a3, a1, a2
        EXPECT  a3, 0x00000000, 523
        li      a1, 0xfffffffe
        li      a2, 0x00000000
        divu    a3, a1, a2
        EXPECT  a3, 0xffffffff, 524
        li      a1, 0xfffffffe
        li      a2, 0x00000001
        divu    a3, a1, a2
        EXPECT  a3, 0xfffffffe, 525
        li      a1, 0xfffffffe
        li      a2, 0x00000002
        divu    a3, a1, a2
        EXPECT  a3, 0x7fffffff, 526
        li      a1, 0xfffffffe
        li      a2, 0xffffffff
        divu    a3, a1, a2
        EXPECT  a3, 0x00000000, 527
        li      a1, 0xfffffffe
        li      a2, 0x80000000
        divu    a3, a1, a2
        EXPECT  a3, 0x00000001, 528
        li      a1, 0xfffffffe
        li      a2, 0x7fffffff
        divu    a3, a1, a2
        EXPECT  a3, 0x00000002, 529
        li      a1, 0xfffffffe
        li      a2, 0xfffffffe
        divu    a3, a1, a2
        EXPECT  a3, 0x00000001, 530
        li      a1, 0x52e6b438
        li      a2, 0xf2a74de4
        divu    a3, a1, a2
        EXPECT  a3, 0x00000000, 531
        li      a1, 0x269e0d37
        li      a2, 0x6513270e
        divu    a3, a1, a2
        EXPECT  a3, 0x00000000, 532
        li      a1, 0xa6a3a450
        li      a2, 0x0c5c7fd0
        divu    a3, a1, a2
        EXPECT  a3, 0x0000000d, 533
        li      a1, 0x128b2f33
        li      a2, 0xd23f0824
        divu    a3, a1, a2
        EXPECT  a3, 0x00000000, 534
        li      a1, 0x892f902b
        li      a2, 0x1818e811
        divu    a3, a1, a2
        EXPECT  a3, 0x00000005, 535
        li      a1, 0x5d9dc9f8
        li      a2, 0x9531985d
        divu    a3, a1, a2
        EXPECT  a3, 0x00000000, 536
# rem
        li      a1, 0x00000000
        li      a2, 0x00000000
        rem     a3, a1, a2
        EXPECT  a3, 0x00000000, 537
        li      a1, 0x00000000
        li      a2, 0x00000001
        rem     a3, a1, a2
        EXPECT  a3, 0x00000000, 538
        li      a1, 0x00000000
        li      a2, 0x00000002
        rem     a3, a1, a2
        EXPECT  a3, 0x00000000, 539
        li      a1, 0x00000000
        li      a2, 0xffffffff
        rem     a3, a1, a2
        EXPECT  a3, 0x00000000, 540
        li      a1, 0x00000000
        li      a2, 0x80000000
        rem     a3, a1, a2
        EXPECT  a3, 0x00000000, 541
        li      a1, 0x00000000
        li      a2, 0x7fffffff
        rem     a3, a1, a2
        EXPECT  a3, 0x00000000, 542
        li      a1, 0x00000000
        li      a2, 0xfffffffe
        rem     a3, a1, a2
        EXPECT  a3, 0x00000000, 543
        li      a1, 0x00000001
        li      a2, 0x00000000
        rem     a3, a1, a2
        EXPECT  a3, 0x00000001, 544
        li      a1, 0x00000001
        li      a2, 0x00000001
        rem     a3, a1, a2
        EXPECT  a3, 0x00000000, 545
        li      a1, 0x00000001
        li      a2, 0x00000002
        rem     a3, a1, a2
        EXPECT  a3, 0x00000001, 546
        li      a1, 0x00000001
        li      a2, 0xffffffff
        rem     a3, a1, a2
        EXPECT  a3, 0x00000000, 547
        li      a1, 0x00000001
        li      a2, 0x80000000
        rem     a3, a1, a2
        EXPECT  a3, 0x00000001, 548
        li      a1, 0x00000001
        li      a2, 0x7fffffff
        rem     a3, a1, a2
        EXPECT  a3, 0x00000001, 549
        li      a1, 0x00000001
        li      a2, 0xfffffffe
        rem     a3, a1, a2
        EXPECT  a3, 0x00000001, 550
        li      a1, 0x00000002
        li      a2, 0x00000000
        rem     a3, a1, a2
        EXPECT  a3, 0x00000002, 551
        li      a1, 0x00000002
        li      a2, 0x00000001
        rem     a3, a1, a2
        EXPECT  a3, 0x00000000, 552
        li      a1, 0x00000002
        li      a2, 0x00000002
        rem     a3, a1, a2
        EXPECT  a3, 0x00000000, 553
        li      a1, 0x00000002
        li      a2, 0xffffffff
        rem     a3, a1, a2
        EXPECT  a3, 0x00000000, 554
        li      a1, 0x00000002
        li      a2, 0x80000000
        rem     a3, a1, a2
        EXPECT  a3, 0x00000002, 555
        li      a1, 0x00000002
        li      a2, 0x7fffffff
        rem     a3, a1, a2
        EXPECT  a3, 0x00000002, 556
        li      a1, 0x00000002
        li      a2, 0xfffffffe
        rem     a3, a1, a2
        EXPECT  a3, 0x00000000, 557
        li      a1, 0xffffffff
        li      a2, 0x00000000
        rem     a3, a1, a2
        EXPECT  a3, 0xffffffff, 558
        li      a1, 0xffffffff
        li      a2, 0x00000001
        rem     a3, a1, a2
        EXPECT  a3, 0x00000000, 559
        li      a1, 0xffffffff
        li      a2, 0x00000002
        rem     a3, a1, a2
        EXPECT  a3, 0xffffffff, 560
        li      a1, 0xffffffff
        li      a2, 0xffffffff
        rem     a3, a1, a2
        EXPECT  a3, 0x00000000, 561
        li      a1, 0xffffffff
        li      a2, 0x80000000
        rem     a3, a1, a2
        EXPECT  a3, 0xffffffff, 562
        li      a1, 0xffffffff
        li      a2, 0x7fffffff
        rem     a3, a1, a2
        EXPECT  a3, 0xffffffff, 563
        li      a1, 0xffffffff
        li      a2, 0xfffffffe
        rem     a3, a1, a2
        EXPECT  a3, 0xffffffff, 564
        li      a1, 0x80000000
        li      a2, 0x00000000
        rem     a3, a1, a2
        EXPECT  a3, 0x80000000, 565
        li      a1, 0x80000000
        li      a2, 0x00000001
        rem     a3, a1, a2
        EXPECT  a3, 0x00000000, 566
        li      a1, 0x80000000
        li      a2, 0x00000002
        rem     a3, a1, a2
        EXPECT  a3, 0x00000000, 567
        li      a1, 0x80000000
        li      a2, 0xffffffff
        rem     a3, a1, a2
        EXPECT  a3, 0x00000000, 568
        li      a1, 0x80000000
        li      a2, 0x80000000
        rem     a3, a1, a2
        EXPECT  a3, 0x00000000, 569
        li      a1, 0x80000000
        li      a2, 0x7fffffff
        rem     a3, a1, a2
        EXPECT  a3, 0xffffffff, 570
        li      a1, 0x80000000
        li      a2, 0xfffffffe
        rem     a3, a1, a2
        EXPECT  a3, 0x00000000, 571
        li      a1, 0x7fffffff
        li      a2, 0x00000000
        rem     a3, a1, a2
        EXPECT  a3, 0x7fffffff, 572
        li      a1, 0x7fffffff
        li      a2, 0x00000001
        rem     a3, a1, a2
        EXPECT  a3, 0x00000000, 573
        li      a1, 0x7fffffff
        li      a2, 0x00000002
        rem     a3, a1, a2
        EXPECT  a3, 0x00000001, 574
        li      a1, 0x7fffffff
        li      a2, 0xffffffff
        rem     a3, a1, a2
        EXPECT  a3, 0x00000000, 575
        li      a1, 0x7fffffff
        li      a2, 0x80000000
        rem     a3, a1, a2
        EXPECT  a3, 0x7fffffff, 576
        li      a1, 0x7fffffff
        li      a2, 0x7fffffff
        rem     a3, a1, a2
        EXPECT  a3, 0x00000000, 577
        li      a1, 0x7fffffff
        li      a2, 0xfffffffe
        rem     a3, a1, a2
        EXPECT  a3, 0x00000001, 578
        li      a1, 0xfffffffe
        li      a2, 0x00000000
        rem     a3, a1, a2
        EXPECT  a3, 0xfffffffe, 579
        li      a1, 0xfffffffe
        li      a2, 0x00000001
        rem     a3, a1, a2
        EXPECT  a3, 0x00000000, 580
        li      a1, 0xfffffffe
        li      a2, 0x00000002
        rem     a3, a1, a2
        EXPECT  a3, 0x00000000, 581
        li      a1, 0xfffffffe
        li      a2, 0xffffffff
        rem     a3, a1, a2
        EXPECT  a3, 0x00000000, 582
        li      a1, 0xfffffffe
        li      a2, 0x80000000
        rem     a3, a1, a2
        EXPECT  a3, 0xfffffffe, 583
        li      a1, 0xfffffffe
        li      a2, 0x7fffffff
        rem     a3, a1, a2
        EXPECT  a3, 0xfffffffe, 584
        li      a1, 0xfffffffe
        li      a2, 0xfffffffe
        rem     a3, a1, a2
        EXPECT  a3, 0x00000000, 585
        li      a1, 0x52e6b438
        li      a2, 0xf2a74de4
        rem     a3, a1, a2
        EXPECT  a3, 0x02d28790, 586
        li      a1, 0x269e0d37
        li      a2, 0x6513270e
        rem     a3, a1, a2
        EXPECT  a3, 0x269e0d37, 587
        li      a1, 0xa6a3a450
        li      a2, 0x0c5c7fd0
        rem     a3, a1, a2
        EXPECT  a3, 0xfd2b2300, 588
        li      a1, 0x128b2f33
        li      a2, 0xd23f0824
        rem     a3, a1, a2
        EXPECT  a3, 0x128b2f33, 589
        li      a1, 0x892f902b
        li      a2, 0x1818e811
        rem     a3, a1, a2
        EXPECT  a3, 0xe993306f, 590
        li      a1, 0x5d9dc9f8
        li      a2, 0x9531985d
        rem     a3, a1, a2
        EXPECT  a3, 0x5d9dc9f8, 591
# remu
        li      a1, 0x00000000
        li      a2, 0x00000000
        remu    a3, a1, a2
        EXPECT  a3, 0x00000000, 592
        li      a1, 0x00000000
        li      a2, 0x00000001
        remu    a3, a1, a2
        EXPECT  a3, 0x00000000, 593
        li      a1, 0x00000000
        li      a2, 0x00000002
        remu    a3, a1, a2
        EXPECT  a3, 0x00000000, 594
        li      a1, 0x00000000
        li      a2, 0xffffffff
        remu    a3, a1, a2
        EXPECT  a3, 0x00000000, 595
        li      a1, 0x00000000
        li      a2, 0x80000000
        remu    a3, a1, a2
        EXPECT  a3, 0x00000000, 596
        li      a1, 0x00000000
        li      a2, 0x7fffffff
        remu    a3, a1, a2
        EXPECT  a3, 0x00000000, 597
        li      a1, 0x00000000
        li      a2, 0xfffffffe
        remu    a3, a1, a2
        EXPECT  a3, 0x00000000, 598
        li      a1, 0x00000001
        li      a2, 0x00000000
        remu    a3, a1, a2
        EXPECT  a3, 0x00000001, 599
        li      a1, 0x00000001
        li      a2, 0x00000001
        remu    a3, a1, a2
        EXPECT  a3, 0x00000000, 600
        li      a1, 0x00000001
        li      a2, 0x00000002
        remu    a3, a1, a2
        EXPECT  a3, 0x00000001, 601
        li      a1, 0x00000001
        li      a2, 0xffffffff
        remu    a3, a1, a2
        EXPECT  a3, 0x00000001, 602
        li      a1, 0x00000001
        li      a2, 0x80000000
        remu    a3, a1, a2
        EXPECT  a3, 0x00000001, 603
        li      a1, 0x00000001
        li      a2, 0x7fffffff
        remu    a3, a1, a2
        EXPECT  a3, 0x00000001, 604
        li      a1, 0x00000001
        li      a2, 0xfffffffe
        remu    a3, a1, a2
        EXPECT  a3, 0x00000001, 605
        li      a1, 0x00000002
        li      a2, 0x00000000
        remu    a3, a1, a2
        EXPECT  a3, 0x00000002, 606
        li      a1, 0x00000002
        li      a2, 0x00000001
        remu    a3, a1, a2
        EXPECT  a3, 0x00000000, 607
        li      a1, 0x00000002
        li      a2, 0x00000002
        remu    a3, a1, a2
        EXPECT  a3, 0x00000000, 608
        li      a1, 0x00000002
        li      a2, 0xffffffff
        remu    a3, a1, a2
        EXPECT  a3, 0x00000002, 609
        li      a1, 0x00000002
        li      a2, 0x80000000
        remu    a3, a1, a2
        EXPECT  a3, 0x00000002, 610
        li      a1, 0x00000002
        li      a2, 0x7fffffff
        remu    a3, a1, a2
        EXPECT  a3, 0x00000002, 611
        li      a1, 0x00000002
        li      a2, 0xfffffffe
        remu    a3, a1, a2
        EXPECT  a3, 0x00000002, 612
        li      a1, 0xffffffff
        li      a2, 0x00000000
        remu    a3, a1, a2
        EXPECT  a3, 0xffffffff, 613
        li      a1, 0xffffffff
        li      a2, 0x00000001
        remu    a3, a1, a2
        EXPECT  a3, 0x00000000, 614
        li      a1, 0xffffffff
        li      a2, 0x00000002
        remu    a3, a1, a2
        EXPECT  a3, 0x00000001, 615
        li      a1, 0xffffffff
        li      a2, 0xffffffff
        remu    a3, a1, a2
        EXPECT  a3, 0x00000000, 616
        li      a1, 0xffffffff
        li      a2, 0x80000000
        remu    a3, a1, a2
        EXPECT  a3, 0x7fffffff, 617
        li      a1, 0xffffffff
        li      a2, 0x7fffffff
        remu    a3, a1, a2
        EXPECT  a3, 0x00000001, 618
        li      a1, 0xffffffff
        li      a2, 0xfffffffe
        remu    a3, a1, a2
        EXPECT  a3, 0x00000001, 619
        li      a1, 0x80000000
        li      a2, 0x00000000
        remu    a3, a1, a2
        EXPECT  a3, 0x80000000, 620
        li      a1, 0x80000000
        li      a2, 0x00000001
        remu    a3, a1, a2
        EXPECT  a3, 0x00000000, 621
        li      a1, 0x80000000
        li      a2, 0x00000002
        remu    a3, a1, a2
        EXPECT  a3, 0x00000000, 622
        li      a1, 0x80000000
        li      a2, 0xffffffff
        remu    a3, a1, a2
        EXPECT  a3, 0x80000000, 623
        li      a1, 0x80000000
        li      a2, 0x80000000
        remu    a3, a1, a2
        EXPECT  a3, 0x00000000, 624
        li      a1, 0x80000000
        li      a2, 0x7fffffff
        remu    a3, a1, a2
        EXPECT  a3, 0x00000001, 625
        li      a1, 0x80000000
        li      a2, 0xfffffffe
        remu    a3, a1, a2
        EXPECT  a3, 0x80000000, 626
        li      a1, 0x7fffffff
        li      a2, 0x00000000
        remu    a3, a1, a2
        EXPECT  a3, 0x7fffffff, 627
        li      a1, 0x7fffffff
        li      a2, 0x00000001
        remu    a3, a1, a2
        EXPECT  a3, 0x00000000, 628
        li      a1, 0x7fffffff
        li      a2, 0x00000002
        remu    a3, a1, a2
        EXPECT  a3, 0x00000001, 629
        li      a1, 0x7fffffff
        li      a2, 0xffffffff
        remu    a3, a1, a2
        EXPECT  a3, 0x7fffffff, 630
        li      a1, 0x7fffffff
        li      a2, 0x80000000
        remu    a3, a1, a2
        EXPECT  a3, 0x7fffffff, 631
        li      a1, 0x7fffffff
        li      a2, 0x7fffffff
        remu    a3, a1, a2
        EXPECT  a3, 0x00000000, 632
        li      a1, 0x7fffffff
        li      a2, 0xfffffffe
        remu    a3, a1, a2
        EXPECT  a3, 0x7fffffff, 633
        li      a1, 0xfffffffe
        li      a2, 0x00000000
        remu    a3, a1, a2
        EXPECT  a3, 0xfffffffe, 634
        li      a1, 0xfffffffe
        li      a2, 0x00000001
        remu    a3, a1, a2
        EXPECT  a3, 0x00000000, 635
        li      a1, 0xfffffffe
        li      a2, 0x00000002
        remu    a3, a1, a2
        EXPECT  a3, 0x00000000, 636
        li      a1, 0xfffffffe
        li      a2, 0xffffffff
        remu    a3, a1, a2
        EXPECT  a3, 0xfffffffe, 637
        li      a1, 0xfffffffe
        li      a2, 0x80000000
        remu    a3, a1, a2
        EXPECT  a3, 0x7ffffffe, 638
        li      a1, 0xfffffffe
        li      a2, 0x7fffffff
        remu    a3, a1, a2
        EXPECT  a3, 0x00000000, 639
        li      a1, 0xfffffffe
        li      a2, 0xfffffffe
        remu    a3, a1, a2
        EXPECT  a3, 0x00000000, 640
        li      a1, 0x52e6b438
        li      a2, 0xf2a74de4
        remu    a3, a1, a2
        EXPECT  a3, 0x52e6b438, 641
        li      a1, 0x269e0d37
        li      a2, 0x6513270e
        remu    a3, a1, a2
        EXPECT  a3, 0x269e0d37, 642
        li      a1, 0xa6a3a450
        li      a2, 0x0c5c7fd0
        remu    a3, a1, a2
        EXPECT  a3, 0x05f126c0, 643
        li      a1, 0x128b2f33
        li      a2, 0xd23f0824
        remu    a3, a1, a2
        EXPECT  a3, 0x128b2f33, 644
        li      a1, 0x892f902b
        li      a2, 0x1818e811
        remu    a3, a1, a2
        EXPECT  a3, 0x10b307d6, 645
        li      a1, 0x5d9dc9f8
        li      a2, 0x9531985d
        remu    a3, a1, a2
        EXPECT  a3, 0x5d9dc9f8, 646
# addi
        li      a1, 0x00000000
        addi    a3, a1, 0
        EXPECT  a3, 0x00000000, 647
        li      a1, 0x00000000
        addi    a3, a1, 1
        EXPECT  a3, 0x00000001, 648
        li      a1, 0x00000000
        addi    a3, a1, -1
        EXPECT  a3, 0xffffffff, 649
        li      a1, 0x00000000
        addi    a3, a1, 2047
        EXPECT  a3, 0x000007ff, 650
        li      a1, 0x00000000
        addi    a3, a1, -2048
        EXPECT  a3, 0xfffff800, 651
        li      a1, 0x00000000
        addi    a3, a1, 1365
        EXPECT  a3, 0x00000555, 652
        li      a1, 0x00000001
        addi    a3, a1, 0
        EXPECT  a3, 0x00000001, 653
        li      a1, 0x00000001
        addi    a3, a1, 1
        EXPECT  a3, 0x00000002, 654
        li      a1, 0x00000001
        addi    a3, a1, -1
        EXPECT  a3, 0x00000000, 655
        li      a1, 0x00000001
        addi    a3, a1, 2047
        EXPECT  a3, 0x00000800, 656
        li      a1, 0x00000001
        addi    a3, a1, -2048
        EXPECT  a3, 0xfffff801, 657
        li      a1, 0x00000001
        addi    a3, a1, 1365
        EXPECT  a3, 0x00000556, 658
        li      a1, 0x00000002
        addi    a3, a1, 0
        EXPECT  a3, 0x00000002, 659
        li      a1, 0x00000002
        addi    a3, a1, 1
        EXPECT  a3, 0x00000003, 660
        li      a1, 0x00000002
        addi    a3, a1, -1
        EXPECT  a3, 0x00000001, 661
        li      a1, 0x00000002
        addi    a3, a1, 2047
        EXPECT  a3, 0x00000801, 662
        li      a1, 0x00000002
        addi    a3, a1, -2048
        EXPECT  a3, 0xfffff802, 663
        li      a1, 0x00000002
        addi    a3, a1, 1365
        EXPECT  a3, 0x00000557, 664
        li      a1, 0xffffffff
        addi    a3, a1, 0
        EXPECT  a3, 0xffffffff, 665
        li      a1, 0xffffffff
        addi    a3, a1, 1
        EXPECT  a3, 0x00000000, 666
        li      a1, 0xffffffff
        addi    a3, a1, -1
        EXPECT  a3, 0xfffffffe, 667
        li      a1, 0xffffffff
        addi    a3, a1, 2047
        EXPECT  a3, 0x000007fe, 668
        li      a1, 0xffffffff
        addi    a3, a1, -2048
        EXPECT  a3, 0xfffff7ff, 669
        li      a1, 0xffffffff
        addi    a3, a1, 1365
        EXPECT  a3, 0x00000554, 670
        li      a1, 0x80000000
        addi    a3, a1, 0
        EXPECT  a3, 0x80000000, 671
        li      a1, 0x80000000
        addi    a3, a1, 1
        EXPECT  a3, 0x80000001, 672
        li      a1, 0x80000000
        addi    a3, a1, -1
        EXPECT  a3, 0x7fffffff, 673
        li      a1, 0x80000000
        addi    a3, a1, 2047
        EXPECT  a3, 0x800007ff, 674
        li      a1, 0x80000000
        addi    a3, a1, -2048
        EXPECT  a3, 0x7ffff800, 675
        li      a1, 0x80000000
        addi    a3, a1, 1365
        EXPECT  a3, 0x80000555, 676
        li      a1, 0x7fffffff
        addi    a3, a1, 0
        EXPECT  a3, 0x7fffffff, 677
        li      a1, 0x7fffffff
        addi    a3, a1, 1
        EXPECT  a3, 0x80000000, 678
        li      a1, 0x7fffffff
        addi    a3, a1, -1
        EXPECT  a3, 0x7ffffffe, 679
        li      a1, 0x7fffffff
        addi    a3, a1, 2047
        EXPECT  a3, 0x800007fe, 680
        li      a1, 0x7fffffff
        addi    a3, a1, -2048
        EXPECT  a3, 0x7ffff7ff, 681
        li      a1, 0x7fffffff
        addi    a3, a1, 1365
        EXPECT  a3, 0x80000554, 682
# slti
        li      a1, 0x00000000
        slti    a3, a1, 0
        EXPECT  a3, 0x00000000, 683
        li      a1, 0x00000000
        slti    a3, a1, 1
        EXPECT  a3, 0x00000001, 684
        li      a1, 0x00000000
        slti    a3, a1, -1
        EXPECT  a3, 0x00000000, 685
        li      a1, 0x00000000
        slti    a3, a1, 2047
        EXPECT  a3, 0x00000001, 686
        li      a1, 0x00000000
        slti    a3, a1, -2048
        EXPECT  a3, 0x00000000, 687
        li      a1, 0x00000000
        slti    a3, a1, 1365
        EXPECT  a3, 0x00000001, 688
        li      a1, 0x00000001
        slti    a3, a1, 0
        EXPECT  a3, 0x00000000, 689
        li      a1, 0x00000001
        slti    a3, a1, 1
        EXPECT  a3, 0x00000000, 690
        li      a1, 0x00000001
        slti    a3, a1, -1
        EXPECT  a3, 0x00000000, 691
        li      a1, 0x00000001
        slti    a3, a1, 2047
        EXPECT  a3, 0x00000001, 692
        li      a1, 0x00000001
        slti    a3, a1, -2048
        EXPECT  a3, 0x00000000, 693
        li      a1, 0x00000001
        slti    a3, a1, 1365
        EXPECT  a3, 0x00000001, 694
        li      a1, 0x00000002
        slti    a3, a1, 0
        EXPECT  a3, 0x00000000, 695
        li      a1, 0x00000002
        slti    a3, a1, 1
        EXPECT  a3, 0x00000000, 696
        li      a1, 0x00000002
        slti    a3, a1, -1
        EXPECT  a3, 0x00000000, 697
        li      a1, 0x00000002
        slti    a3, a1, 2047
        EXPECT  a3, 0x00000001, 698
        li      a1, 0x00000002
        slti    a3, a1, -2048
        EXPECT  a3, 0x00000000, 699
        li      a1, 0x00000002
        slti    a3, a1, 1365
        EXPECT  a3, 0x00000001, 700
        li      a1, 0xffffffff
        slti    a3, a1, 0
        EXPECT  a3, 0x00000001, 701
        li      a1, 0xffffffff
        slti    a3, a1, 1
        EXPECT  a3, 0x00000001, 702
        li      a1, 0xffffffff
        slti    a3, a1, -1
        EXPECT  a3, 0x00000000, 703
        li      a1, 0xffffffff
        slti    a3, a1, 2047
        EXPECT  a3, 0x00000001, 704
        li      a1, 0xffffffff
        slti    a3, a1, -2048
        EXPECT  a3, 0x00000000, 705
        li      a1, 0xffffffff
        slti    a3, a1, 1365
        EXPECT  a3, 0x00000001, 706
        li      a1, 0x80000000
        slti    a3, a1, 0
        EXPECT  a3, 0x00000001, 707
        li      a1, 0x80000000
        slti    a3, a1, 1
        EXPECT  a3, 0x00000001, 708
        li      a1, 0x80000000
        slti    a3, a1, -1
        EXPECT  a3, 0x00000001, 709
        li      a1, 0x80000000
        slti    a3, a1, 2047
        EXPECT  a3, 0x00000001, 710
        li      a1, 0x80000000
        slti    a3, a1, -2048
        EXPECT  a3, 0x00000001, 711
        li      a1, 0x80000000
        slti    a3, a1, 1365
        EXPECT  a3, 0x00000001, 712
        li      a1, 0x7fffffff
        slti    a3, a1, 0
        EXPECT  a3, 0x00000000, 713
        li      a1, 0x7fffffff
        slti    a3, a1, 1
        EXPECT  a3, 0x00000000, 714
        li      a1, 0x7fffffff
        slti    a3, a1, -1
        EXPECT  a3, 0x00000000, 715
        li      a1, 0x7fffffff
        slti    a3, a1, 2047
        EXPECT  a3, 0x00000000, 716
        li      a1, 0x7fffffff
        slti    a3, a1, -2048
        EXPECT  a3, 0x00000000, 717
        li      a1, 0x7fffffff
        slti    a3, a1, 1365
        EXPECT  a3, 0x00000000, 718
# sltiu
        li      a1, 0x00000000
        sltiu   a3, a1, 0
        EXPECT  a3, 0x00000000, 719
        li      a1, 0x00000000
        sltiu   a3, a1, 1
        EXPECT  a3, 0x00000001, 720
        li      a1, 0x00000000
        sltiu   a3, a1, -1
        EXPECT  a3, 0x00000001, 721
        li      a1, 0x00000000
        sltiu   a3, a1, 2047
        EXPECT  a3, 0x00000001, 722
        li      a1, 0x00000000
        sltiu   a3, a1, -2048
        EXPECT  a3, 0x00000001, 723
        li      a1, 0x00000000
        sltiu   a3, a1, 1365
        EXPECT  a3, 0x00000001, 724
        li      a1, 0x00000001
        sltiu   a3, a1, 0
        EXPECT  a3, 0x00000000, 725
        li      a1, 0x00000001
        sltiu   a3, a1, 1
        EXPECT  a3, 0x00000000, 726
        li      a1, 0x00000001
        sltiu   a3, a1, -1
        EXPECT  a3, 0x00000001, 727
        li      a1, 0x00000001
        sltiu   a3, a1, 2047
        EXPECT  a3, 0x00000001, 728
        li      a1, 0x00000001
        sltiu   a3, a1, -2048
        EXPECT  a3, 0x00000001, 729
        li      a1, 0x00000001
        sltiu   a3, a1, 1365
        EXPECT  a3, 0x00000001, 730
        li      a1, 0x00000002
        sltiu   a3, a1, 0
        EXPECT  a3, 0x00000000, 731
        li      a1, 0x00000002
        sltiu   a3, a1, 1
        EXPECT  a3, 0x00000000, 732
        li      a1, 0x00000002
        sltiu   a3, a1, -1
        EXPECT  a3, 0x00000001, 733
        li      a1, 0x00000002
        sltiu   a3, a1, 2047
        EXPECT  a3, 0x00000001, 734
        li      a1, 0x00000002
        sltiu   a3, a1, -2048
        EXPECT  a3, 0x00000001, 735
        li      a1, 0x00000002
        sltiu   a3, a1, 1365
        EXPECT  a3, 0x00000001, 736
        li      a1, 0xffffffff
        sltiu   a3, a1, 0
        EXPECT  a3, 0x00000000, 737
        li      a1, 0xffffffff
        sltiu   a3, a1, 1
        EXPECT  a3, 0x00000000, 738
        li      a1, 0xffffffff
        sltiu   a3, a1, -1
        EXPECT  a3, 0x00000000, 739
        li      a1, 0xffffffff
        sltiu   a3, a1, 2047
        EXPECT  a3, 0x00000000, 740
        li      a1, 0xffffffff
        sltiu   a3, a1, -2048
        EXPECT  a3, 0x00000000, 741
        li      a1, 0xffffffff
        sltiu   a3, a1, 1365
        EXPECT  a3, 0x00000000, 742
        li      a1, 0x80000000
        sltiu   a3, a1, 0
        EXPECT  a3, 0x00000000, 743
        li      a1, 0x80000000
        sltiu   a3, a1, 1
        EXPECT  a3, 0x00000000, 744
        li      a1, 0x80000000
        sltiu   a3, a1, -1
        EXPECT  a3, 0x00000001, 745
        li      a1, 0x80000000
        sltiu   a3, a1, 2047
        EXPECT  a3, 0x00000000, 746
        li      a1, 0x80000000
        sltiu   a3, a1, -2048
        EXPECT  a3, 0x00000001, 747
        li      a1, 0x80000000
        sltiu   a3, a1, 1365
        EXPECT  a3, 0x00000000, 748
        li      a1, 0x7fffffff
        sltiu   a3, a1, 0
        EXPECT  a3, 0x00000000, 749
        li      a1, 0x7fffffff
        sltiu   a3, a1, 1
        EXPECT  a3, 0x00000000, 750
        li      a1, 0x7fffffff
        sltiu   a3, a1, -1
        EXPECT  a3, 0x00000001, 751
        li      a1, 0x7fffffff
        sltiu   a3, a1, 2047
        EXPECT  a3, 0x00000000, 752
        li      a1, 0x7fffffff
        sltiu   a3, a1, -2048
        EXPECT  a3, 0x00000001, 753
        li      a1, 0x7fffffff
        sltiu   a3, a1, 1365
        EXPECT  a3, 0x00000000, 754
# xori
        li      a1, 0x00000000
        xori    a3, a1, 0
        EXPECT  a3, 0x00000000, 755
        li      a1, 0x00000000
        xori    a3, a1, 1
        EXPECT  a3, 0x00000001, 756
        li      a1, 0x00000000
        xori    a3, a1, -1
        EXPECT  a3, 0xffffffff, 757
        li      a1, 0x00000000
        xori    a3, a1, 2047
        EXPECT  a3, 0x000007ff, 758
        li      a1, 0x00000000
        xori    a3, a1, -2048
        EXPECT  a3, 0xfffff800, 759
        li      a1, 0x00000000
        xori    a3, a1, 1365
        EXPECT  a3, 0x00000555, 760
        li      a1, 0x00000001
        xori    a3, a1, 0
        EXPECT  a3, 0x00000001, 761
        li      a1, 0x00000001
        xori    a3, a1, 1
        EXPECT  a3, 0x00000000, 762
        li      a1, 0x00000001
        xori    a3, a1, -1
        EXPECT  a3, 0xfffffffe, 763
        li      a1, 0x00000001
        xori    a3, a1, 2047
        EXPECT  a3, 0x000007fe, 764
        li      a1, 0x00000001
        xori    a3, a1, -2048
        EXPECT  a3, 0xfffff801, 765
        li      a1, 0x00000001
        xori    a3, a1, 1365
        EXPECT  a3, 0x00000554, 766
        li      a1, 0x00000002
        xori    a3, a1, 0
        EXPECT  a3, 0x00000002, 767
        li      a1, 0x00000002
        xori    a3, a1, 1
        EXPECT  a3, 0x00000003, 768
        li      a1, 0x00000002
        xori    a3, a1, -1
        EXPECT  a3, 0xfffffffd, 769
        li      a1, 0x00000002
        xori    a3, a1, 2047
        EXPECT  a3, 0x000007fd, 770
        li      a1, 0x00000002
        xori    a3, a1, -2048
        EXPECT  a3, 0xfffff802, 771
        li      a1, 0x00000002
        xori    a3, a1, 1365
        EXPECT  a3, 0x00000557, 772
        li      a1, 0xffffffff
        xori    a3, a1, 0
        EXPECT  a3, 0xffffffff, 773
        li      a1, 0xffffffff
        xori    a3, a1, 1
        EXPECT  a3, 0xfffffffe, 774
        li      a1, 0xffffffff
        xori    a3, a1, -1
        EXPECT  a3, 0x00000000, 775
        li      a1, 0xffffffff
        xori    a3, a1, 2047
        EXPECT  a3, 0xfffff800, 776
        li      a1, 0xffffffff
        xori    a3, a1, -2048
        EXPECT  a3, 0x000007ff, 777
        li      a1, 0xffffffff
        xori    a3, a1, 1365
        EXPECT  a3, 0xfffffaaa, 778
        li      a1, 0x80000000
        xori    a3, a1, 0
        EXPECT  a3, 0x80000000, 779
        li      a1, 0x80000000
        xori    a3, a1, 1
        EXPECT  a3, 0x80000001, 780
        li      a1, 0x80000000
        xori    a3, a1, -1
        EXPECT  a3, 0x7fffffff, 781
        li      a1, 0x80000000
        xori    a3, a1, 2047
        EXPECT  a3, 0x800007ff, 782
        li      a1, 0x80000000
        xori    a3, a1, -2048
        EXPECT  a3, 0x7ffff800, 783
        li      a1, 0x80000000
        xori    a3, a1, 1365
        EXPECT  a3, 0x80000555, 784
        li      a1, 0x7fffffff
        xori    a3, a1, 0
        EXPECT  a3, 0x7fffffff, 785
        li      a1, 0x7fffffff
        xori    a3, a1, 1
        EXPECT  a3, 0x7ffffffe, 786
        li      a1, 0x7fffffff
        xori    a3, a1, -1
        EXPECT  a3, 0x80000000, 787
        li      a1, 0x7fffffff
        xori    a3, a1, 2047
        EXPECT  a3, 0x7ffff800, 788
        li      a1, 0x7fffffff
        xori    a3, a1, -2048
        EXPECT  a3, 0x800007ff, 789
        li      a1, 0x7fffffff
        xori    a3, a1, 1365
        EXPECT  a3, 0x7ffffaaa, 790
# ori
        li      a1, 0x00000000
        ori     a3, a1, 0
        EXPECT  a3, 0x00000000, 791
        li      a1, 0x00000000
        ori     a3, a1, 1
        EXPECT  a3, 0x00000001, 792
        li      a1, 0x00000000
        ori     a3, a1, -1
        EXPECT  a3, 0xffffffff, 793
        li      a1, 0x00000000
        ori     a3, a1, 2047
        EXPECT  a3, 0x000007ff, 794
        li      a1, 0x00000000
        ori     a3, a1, -2048
        EXPECT  a3, 0xfffff800, 795
        li      a1, 0x00000000
        ori     a3, a1, 1365
        EXPECT  a3, 0x00000555, 796
        li      a1, 0x00000001
        ori     a3, a1, 0
        EXPECT  a3, 0x00000001, 797
        li      a1, 0x00000001
        ori     a3, a1, 1
        EXPECT  a3, 0x00000001, 798
        li      a1, 0x00000001
        ori     a3, a1, -1
        EXPECT  a3, 0xffffffff, 799
        li      a1, 0x00000001
        ori     a3, a1, 2047
        EXPECT  a3, 0x000007ff, 800
        li      a1, 0x00000001
        ori     a3, a1, -2048
        EXPECT  a3, 0xfffff801, 801
        li      a1, 0x00000001
        ori     a3, a1, 1365
        EXPECT  a3, 0x00000555, 802
        li      a1, 0x00000002
        ori     a3, a1, 0
        EXPECT  a3, 0x00000002, 803
        li      a1, 0x00000002
        ori     a3, a1, 1
        EXPECT  a3, 0x00000003, 804
        li      a1, 0x00000002
        ori     a3, a1, -1
        EXPECT  a3, 0xffffffff, 805
        li      a1, 0x00000002
        ori     a3, a1, 2047
        EXPECT  a3, 0x000007ff, 806
        li      a1, 0x00000002
        ori     a3, a1, -2048
        EXPECT  a3, 0xfffff802, 807
        li      a1, 0x00000002
        ori     a3, a1, 1365
        EXPECT  a3, 0x00000557, 808
        li      a1, 0xffffffff
        ori     a3, a1, 0
        EXPECT  a3, 0xffffffff, 809
        li      a1, 0xffffffff
        ori     a3, a1, 1
        EXPECT  a3, 0xffffffff, 810
        li      a1, 0xffffffff
        ori     a3, a1, -1
        EXPECT  a3, 0xffffffff, 811
        li      a1, 0xffffffff
        ori     a3, a1, 2047
        EXPECT  a3, 0xffffffff, 812
        li      a1, 0xffffffff
        ori     a3, a1, -2048
        EXPECT  a3, 0xffffffff, 813
        li      a1, 0xffffffff
        ori     a3, a1, 1365
        EXPECT  a3, 0xffffffff, 814
        li      a1, 0x80000000
        ori     a3, a1, 0
        EXPECT  a3, 0x80000000, 815
        li      a1, 0x80000000
        ori     a3, a1, 1
        EXPECT  a3, 0x80000001, 816
        li      a1, 0x80000000
        ori     a3, a1, -1
        EXPECT  a3, 0xffffffff, 817
        li      a1, 0x80000000
        ori     a3, a1, 2047
        EXPECT  a3, 0x800007ff, 818
        li      a1, 0x80000000
        ori     a3, a1, -2048
        EXPECT  a3, 0xfffff800, 819
        li      a1, 0x80000000
        ori     a3, a1, 1365
        EXPECT  a3, 0x80000555, 820
        li      a1, 0x7fffffff
        ori     a3, a1, 0
        EXPECT  a3, 0x7fffffff, 821
        li      a1, 0x7fffffff
        ori     a3, a1, 1
        EXPECT  a3, 0x7fffffff, 822
        li      a1, 0x7fffffff
        ori     a3, a1, -1
        EXPECT  a3, 0xffffffff, 823
        li      a1, 0x7fffffff
        ori     a3, a1, 2047
        EXPECT  a3, 0x7fffffff, 824
        li      a1, 0x7fffffff
        ori     a3, a1, -2048
        EXPECT  a3, 0xffffffff, 825
        li      a1, 0x7fffffff
        ori     a3, a1, 1365
        EXPECT  a3, 0x7fffffff, 826
# andi
        li      a1, 0x00000000
        andi    a3, a1, 0
        EXPECT  a3, 0x00000000, 827
        li      a1, 0x00000000
        andi    a3, a1, 1
        EXPECT  a3, 0x00000000, 828
        li      a1, 0x00000000
        andi    a3, a1, -1
        EXPECT  a3, 0x00000000, 829
        li      a1, 0x00000000
        andi    a3, a1, 2047
        EXPECT  a3, 0x00000000, 830
        li      a1, 0x00000000
        andi    a3, a1, -2048
        EXPECT  a3, 0x00000000, 831
        li      a1, 0x00000000
        andi    a3, a1, 1365
        EXPECT  a3, 0x00000000, 832
        li      a1, 0x00000001
        andi    a3, a1, 0
        EXPECT  a3, 0x00000000, 833
        li      a1, 0x00000001
        andi    a3, a1, 1
        EXPECT  a3, 0x00000001, 834
        li      a1, 0x00000001
        andi    a3, a1, -1
        EXPECT  a3, 0x00000001, 835
        li      a1, 0x00000001
        andi    a3, a1, 2047
        EXPECT  a3, 0x00000001, 836
        li      a1, 0x00000001
        andi    a3, a1, -2048
        EXPECT  a3, 0x00000000, 837
        li      a1, 0x00000001
        andi    a3, a1, 1365
        EXPECT  a3, 0x00000001, 838
        li      a1, 0x00000002
        andi    a3, a1, 0
        EXPECT  a3, 0x00000000, 839
        li      a1, 0x00000002
        andi    a3, a1, 1
        EXPECT  a3, 0x00000000, 840
        li      a1, 0x00000002
        andi    a3, a1, -1
        EXPECT  a3, 0x00000002, 841
        li      a1, 0x00000002
        andi    a3, a1, 2047
        EXPECT  a3, 0x00000002, 842
        li      a1, 0x00000002
        andi    a3, a1, -2048
        EXPECT  a3, 0x00000000, 843
        li      a1, 0x00000002
        andi    a3, a1, 1365
        EXPECT  a3, 0x00000000, 844
        li      a1, 0xffffffff
        andi    a3, a1, 0
        EXPECT  a3, 0x00000000, 845
        li      a1, 0xffffffff
        andi    a3, a1, 1
        EXPECT  a3, 0x00000001, 846
        li      a1, 0xffffffff
        andi    a3, a1, -1
        EXPECT  a3, 0xffffffff, 847
        li      a1, 0xffffffff
        andi    a3, a1, 2047
        EXPECT  a3, 0x000007ff, 848
        li      a1, 0xffffffff
        andi    a3, a1, -2048
        EXPECT  a3, 0xfffff800, 849
        li      a1, 0xffffffff
        andi    a3, a1, 1365
        EXPECT  a3, 0x00000555, 850
        li      a1, 0x80000000
        andi    a3, a1, 0
        EXPECT  a3, 0x00000000, 851
        li      a1, 0x80000000
        andi    a3, a1, 1
        EXPECT  a3, 0x00000000, 852
        li      a1, 0x80000000
        andi    a3, a1, -1
        EXPECT  a3, 0x80000000, 853
        li      a1, 0x80000000
        andi    a3, a1, 2047
        EXPECT  a3, 0x00000000, 854
        li      a1, 0x80000000
        andi    a3, a1, -2048
        EXPECT  a3, 0x80000000, 855
        li      a1, 0x80000000
        andi    a3, a1, 1365
        EXPECT  a3, 0x00000000, 856
        li      a1, 0x7fffffff
        andi    a3, a1, 0
        EXPECT  a3, 0x00000000, 857
        li      a1, 0x7fffffff
        andi    a3, a1, 1
        EXPECT  a3, 0x00000001, 858
        li      a1, 0x7fffffff
        andi    a3, a1, -1
        EXPECT  a3, 0x7fffffff, 859
        li      a1, 0x7fffffff
        andi    a3, a1, 2047
        EXPECT  a3, 0x000007ff, 860
        li      a1, 0x7fffffff
        andi    a3, a1, -2048
        EXPECT  a3, 0x7ffff800, 861
        li      a1, 0x7fffffff
        andi    a3, a1, 1365
        EXPECT  a3, 0x00000555, 862
# slli
        li      a1, 0x80000001
        slli    a3, a1, 0
        EXPECT  a3, 0x80000001, 863
        li      a1, 0x80000001
        slli    a3, a1, 1
        EXPECT  a3, 0x00000002, 864
        li      a1, 0x80000001
        slli    a3, a1, 15
        EXPECT  a3, 0x00008000, 865
        li      a1, 0x80000001
        slli    a3, a1, 31
        EXPECT  a3, 0x80000000, 866
        li      a1, 0x7fffffff
        slli    a3, a1, 0
        EXPECT  a3, 0x7fffffff, 867
        li      a1, 0x7fffffff
        slli    a3, a1, 1
        EXPECT  a3, 0xfffffffe, 868
        li      a1, 0x7fffffff
        slli    a3, a1, 15
        EXPECT  a3, 0xffff8000, 869
        li      a1, 0x7fffffff
        slli    a3, a1, 31
        EXPECT  a3, 0x80000000, 870
        li      a1, 0xf0f0f0f0
        slli    a3, a1, 0
        EXPECT  a3, 0xf0f0f0f0, 871
        li      a1, 0xf0f0f0f0
        slli    a3, a1, 1
        EXPECT  a3, 0xe1e1e1e0, 872
        li      a1, 0xf0f0f0f0
        slli    a3, a1, 15
        EXPECT  a3, 0x78780000, 873
        li      a1, 0xf0f0f0f0
        slli    a3, a1, 31
        EXPECT  a3, 0x00000000, 874
# srli
        li      a1, 0x80000001
        srli    a3, a1, 0
        EXPECT  a3, 0x80000001, 875
        li      a1, 0x80000001
        srli    a3, a1, 1
        EXPECT  a3, 0x40000000, 876
        li      a1, 0x80000001
        srli    a3, a1, 15
        EXPECT  a3, 0x00010000, 877
        li      a1, 0x80000001
        srli    a3, a1, 31
        EXPECT  a3, 0x00000001, 878
        li      a1, 0x7fffffff
        srli    a3, a1, 0
        EXPECT  a3, 0x7fffffff, 879
        li      a1, 0x7fffffff
        srli    a3, a1, 1
        EXPECT  a3, 0x3fffffff, 880
        li      a1, 0x7fffffff
        srli    a3, a1, 15
        EXPECT  a3, 0x0000ffff, 881
        li      a1, 0x7fffffff
        srli    a3, a1, 31
        EXPECT  a3, 0x00000000, 882
        li      a1, 0xf0f0f0f0
        srli    a3, a1, 0
        EXPECT  a3, 0xf0f0f0f0, 883
        li      a1, 0xf0f0f0f0
        srli    a3, a1, 1
        EXPECT  a3, 0x78787878, 884
        li      a1, 0xf0f0f0f0
        srli    a3, a1, 15
        EXPECT  a3, 0x0001e1e1, 885
        li      a1, 0xf0f0f0f0
        srli    a3, a1, 31
        EXPECT  a3, 0x00000001, 886
# srai
        li      a1, 0x80000001
        srai    a3, a1, 0
        EXPECT  a3, 0x80000001, 887
        li      a1, 0x80000001
        srai    a3, a1, 1
        EXPECT  a3, 0xc0000000, 888
        li      a1, 0x80000001
        srai    a3, a1, 15
        EXPECT  a3, 0xffff0000, 889
        li      a1, 0x80000001
        srai    a3, a1, 31
        EXPECT  a3, 0xffffffff, 890
        li      a1, 0x7fffffff
        srai    a3, a1, 0
        EXPECT  a3, 0x7fffffff, 891
        li      a1, 0x7fffffff
        srai    a3, a1, 1
        EXPECT  a3, 0x3fffffff, 892
        li      a1, 0x7fffffff
        srai    a3, a1, 15
        EXPECT  a3, 0x0000ffff, 893
        li      a1, 0x7fffffff
        srai    a3, a1, 31
        EXPECT  a3, 0x00000000, 894
        li      a1, 0xf0f0f0f0
        srai    a3, a1, 0
        EXPECT  a3, 0xf0f0f0f0, 895
        li      a1, 0xf0f0f0f0
        srai    a3, a1, 1
        EXPECT  a3, 0xf8787878, 896
        li      a1, 0xf0f0f0f0
        srai    a3, a1, 15
        EXPECT  a3, 0xffffe1e1, 897
        li      a1, 0xf0f0f0f0
        srai    a3, a1, 31
        EXPECT  a3, 0xffffffff, 898

        li      a0, 1
        ret

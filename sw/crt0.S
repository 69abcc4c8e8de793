// ============================================================================
// crt0.S  Controller start-up and program end
// ============================================================================

        .equ    MBP_MBX_C2H_MSG0, 0x00028010
        .equ    FAIL_ZERO_RETURN,  0x0bad0000

        .section .text.start, "ax"
        .globl  _start
_start:
        .option push
        .option norelax
        la      gp, __global_pointer$
        .option pop
        la      sp, __stack_top

// Clear .bss
        la      t0, __bss_start
        la      t1, __bss_end
1:      bgeu    t0, t1, 2f
        sw      zero, 0(t0)
        addi    t0, t0, 4
        j       1b
2:
        call    main

// End of program
// A zero from main would never end the test, so it is turned into a fail code.
        .globl  mbp_exit
mbp_exit:
        bnez    a0, 3f
        li      a0, FAIL_ZERO_RETURN
3:      li      t0, MBP_MBX_C2H_MSG0
        sw      a0, 0(t0)
4:      j       4b

        .globl  mbp_pass
mbp_pass:
        li      a0, 1
        j       mbp_exit

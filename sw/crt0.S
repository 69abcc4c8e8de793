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
#ifdef MBP_HOST_EXIT
4:      j       mbp_host_exit
#else
4:      j       4b
#endif

        .globl  mbp_pass
mbp_pass:
        li      a0, 1
        j       mbp_exit

#ifdef MBP_HOST_EXIT
// The ISA reference stops on a write to tohost, 1 for a clean exit. The
// code sits after the program, so the addresses of the first link are kept.
        .section .host_exit, "ax", @progbits
mbp_host_exit:
        la      t0, tohost
        li      t1, 1
        sw      t1, 0(t0)
        sw      zero, 4(t0)
5:      j       5b

        .section .tohost, "aw", @progbits
        .balign 8
        .globl  tohost
tohost: .dword  0
        .globl  fromhost
fromhost:
        .dword  0
#endif

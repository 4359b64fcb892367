# =============================================================================
# crt.S : start-up and exit of the trace programs
# =============================================================================

    .section .text.start
    .globl _start
_start:
    la      sp, __stack_top
    li      t0, 0x6000
    csrs    mstatus, t0
    call    main
    la      t0, exit_code
    sd      a0, 0(t0)
    ebreak

    .bss
    .align  3
    .globl  exit_code
exit_code:
    .dword  0

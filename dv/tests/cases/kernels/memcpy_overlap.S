/* Overlapping copy kernel */

/* Take MEMCPY_EXPECTED from memcpy_overlap_ref.py. */
#define MEMCPY_EXPECTED 0x8147a7512b716656

/* Fill the buffer with byte i = (37 * i + 11) mod 256 */
        .section .data
        .balign 8
        .globl  buf
buf:
        .set    i, 0
        .rept   512
        .byte   (37 * i + 11) & 0xff
        .set    i, i + 1
        .endr

/* Reserve the per-phase checksums */
        .section .bss
        .balign 8
        .globl  phase_sum
phase_sum:
        .space  8 * 9

        .section .text

/*
 * The copy_fwd routines ignore overlap. With a0 above a1 they re-read what
 * they have just written, like an LZ77 match copy.
 */

/* Copy a2 bytes forward from a1 to a0 */
        .globl  copy_fwd_b
copy_fwd_b:
        beqz    a2, 2f
1:      lbu     t0, 0(a1)
        sb      t0, 0(a0)
        addi    a1, a1, 1
        addi    a0, a0, 1
        addi    a2, a2, -1
        bnez    a2, 1b
2:      ret

/* Copy a2 bytes backward from a1 to a0 */
copy_bwd_b:
        beqz    a2, 2f
        add     a0, a0, a2
        add     a1, a1, a2
1:      lbu     t0, -1(a1)
        sb      t0, -1(a0)
        addi    a1, a1, -1
        addi    a0, a0, -1
        addi    a2, a2, -1
        bnez    a2, 1b
2:      ret

/* Copy a2 words forward from a1 to a0 */
        .globl  copy_fwd_w
copy_fwd_w:
        beqz    a2, 2f
1:      lw      t0, 0(a1)
        sw      t0, 0(a0)
        addi    a1, a1, 4
        addi    a0, a0, 4
        addi    a2, a2, -1
        bnez    a2, 1b
2:      ret

/* Copy a2 doublewords forward from a1 to a0 */
        .globl  copy_fwd_d
copy_fwd_d:
        beqz    a2, 2f
1:      ld      t0, 0(a1)
        sd      t0, 0(a0)
        addi    a1, a1, 8
        addi    a0, a0, 8
        addi    a2, a2, -1
        bnez    a2, 1b
2:      ret

/* Copy a2 doublewords backward, a0 and a1 pointing past the end */
copy_bwd_d:
        beqz    a2, 2f
1:      ld      t0, -8(a1)
        sd      t0, -8(a0)
        addi    a1, a1, -8
        addi    a0, a0, -8
        addi    a2, a2, -1
        bnez    a2, 1b
2:      ret

/* Move a2 bytes from a1 to a0 */
        .globl  memmove
memmove:
        beq     a0, a1, 9f
        or      t1, a0, a1
        andi    t1, t1, 7              /* zero when both are aligned */
        bltu    a1, a0, 5f

        /* Copy forward when dst is below src */
        bnez    t1, copy_fwd_b
        srli    t2, a2, 3              /* doublewords */
        beqz    t2, 2f
1:      ld      t0, 0(a1)
        sd      t0, 0(a0)
        addi    a1, a1, 8
        addi    a0, a0, 8
        addi    t2, t2, -1
        bnez    t2, 1b
2:      andi    a2, a2, 7              /* byte tail */
        j       copy_fwd_b

        /* Copy backward when dst is above src */
5:      bnez    t1, copy_bwd_b
        andi    t2, a2, 7              /* byte tail first */
        beqz    t2, 7f
        add     t3, a0, a2
        add     t4, a1, a2
6:      lbu     t0, -1(t4)
        sb      t0, -1(t3)
        addi    t4, t4, -1
        addi    t3, t3, -1
        addi    t2, t2, -1
        bnez    t2, 6b
7:      andi    t2, a2, 7
        sub     t2, a2, t2             /* bytes in whole doublewords */
        add     a0, a0, t2
        add     a1, a1, t2
        srli    a2, a2, 3
        j       copy_bwd_d
9:      ret

/* Hash a1 doublewords at a0 into a0 */
        .globl  checksum
checksum:
        li      t2, 0x100000001b3      /* FNV-1a 64-bit prime */
        li      t1, 0
1:      ld      t0, 0(a0)
        xor     t1, t1, t0
        mul     t1, t1, t2
        srli    t0, t1, 29
        xor     t1, t1, t0
        addi    a0, a0, 8
        addi    a1, a1, -1
        bnez    a1, 1b
        mv      a0, t1
        ret

/* Run one copy phase and store its checksum */
        .macro  PHASE idx, fn, d, s, n
        la      a0, buf + \d
        la      a1, buf + \s
        li      a2, \n
        call    \fn
        call    fold_phase
        sd      a0, (8 * \idx)(s2)
        .endm

/* Fold the buffer checksum into s1 and return it in a0 */
fold_phase:
        addi    sp, sp, -16
        sd      ra, 8(sp)
        la      a0, buf
        li      a1, 64
        call    checksum
        xor     s1, s1, a0
        li      t0, 0x100000001b3
        mul     s1, s1, t0
        ld      ra, 8(sp)
        addi    sp, sp, 16
        ret

        .globl  main
main:
        addi    sp, sp, -32
        sd      ra, 24(sp)
        sd      s1, 16(sp)
        sd      s2, 8(sp)
        li      s1, 0
        la      s2, phase_sum

        /* Run the nine phases */
        PHASE   0, memmove,    8,   0,   200
        PHASE   1, memmove,    16,  40,  300
        PHASE   2, memmove,    101, 96,  150
        PHASE   3, memmove,    3,   10,  250
        PHASE   4, copy_fwd_b, 300, 297, 120
        PHASE   5, copy_fwd_d, 264, 256, 24
        PHASE   6, copy_fwd_w, 140, 128, 40
        PHASE   7, copy_fwd_b, 1,   0,   64
        PHASE   8, memmove,    0,   4,   500

        /* Compare the fold with the model */
        li      t0, MEMCPY_EXPECTED
        li      a0, 0
        beq     s1, t0, 1f
        li      a0, 1
1:      ld      ra, 24(sp)
        ld      s1, 16(sp)
        ld      s2, 8(sp)
        addi    sp, sp, 32
        ret

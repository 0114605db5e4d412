; Lopez-Dahab Montgomery ladder on binary curves, x and Z only. The slot keeps the last
; sum (bx_l, bz_l) and the last double (bx_d, bz_d), doubles one of them chosen by a
; masked select on k_i XOR k_i+1, and adds the two with the affine x of P as their
; difference: 6 products, 5 squarings and 3 additions. P comes as affine x in x1 and a
; nonzero randomizer lambda in z1. kP is left in x1, z1 and (k + 1)P in x2, z2.

.equ bx_l r18
.equ bz_l r19
.equ bx_d r20
.equ bz_d r21
.equ bx_i r22
.equ bz_i r23
.equ b_px r24

.routine RtLadderBinary
    mov     b_px, x1
    mul     bx_l, x1, z1
    mov     bz_l, z1
    mov     bx_d, one_p
    ldi     bz_d, 0
    scal    ladder
    setc    c0, bound-1
binary_slot:
    mul     t0, bx_l, bz_d
    mul     t1, bx_d, bz_l
    sel     bx_i, bx_d, bx_l
    sel     bz_i, bz_d, bz_l
    sqr     t2, bx_i
    sqr     t3, bz_i
    sqr     bx_d, t2
    sqr     t4, t3
    mul     bz_d, t2, t3
    mul     t4, b_m, t4
    xor     t5, t0, t1
    sqr     bz_l, t5
    mul     t5, t0, t1
    mul     bx_l, b_px, bz_l
    xor     bx_d, bx_d, t4
    xor     bx_l, bx_l, t5
    loop    c0, binary_slot

    ; kP is the sum when k_0 is set, (k + 1)P the other point
    scal    bit
    sel     x1, bx_d, bx_l
    sel     z1, bz_d, bz_l
    sel     x2, bx_l, bx_d
    sel     z2, bz_l, bz_d
    end

; Lopez-Dahab Montgomery ladder on binary curves, x and Z only. The slot keeps the last
; sum (bx_l, bz_l) and the last double (bx_d, bz_d), doubles one of them chosen by a
; masked select on k_i XOR k_i+1, and adds the two with the affine x of P as their
; difference: 6 products, 5 squarings and 3 additions. P comes as affine x in x1 and a
; fresh nonzero lambda in z1, and the ladder starts from L = (lambda x : lambda) and
; D = (lambda : 0). kP is left in x1, z1 and (k + 1)P in x2, z2.

.equ bx_l r18
.equ bz_l r19
.equ bx_d r20
.equ bz_d r21
.equ bx_i r22
.equ bz_i r23
.equ b_px r24

.routine RtLadderBinary
    mov     b_px, x1
    mov     bz_l, z1
    ldi     bz_d, 0
    mov     r9, z1
    ldi     t4, 0
    ldi     r10, 0
    scal    ladder
    setc    c0, bound-1

    ; The loop is software-pipelined. Pass i first finishes the sum of slot i + 1
    ; (x ZL, XL and XD), then selects the doubling input of slot i by bit i and issues
    ; b Z^4 before the cross products of slot i. The prologue values make the first
    ; pass finish L = (lambda x : lambda) and D = (lambda : 0). x ZL and XL ZD are on
    ; the loop's dependency chain, so they are lead products (mul.l), whose rows the
    ; multiplier issues ahead of the other product's.
binary_slot:
    mul.l   bx_l, b_px, bz_l
    ; z2 is dead until the end, and each load of 0 into it clears the ALU's result
    ; register, which would otherwise hold one of the two select inputs
    ldi     z2, 0
    sel     bz_i, bz_d, bz_l
    xor     bx_d, r9, t4
    sqr     t3, bz_i
    mul     t1, bx_d, bz_l
    sqr     t4, t3
    mul     t4, b_m, t4
    xor     bx_l, bx_l, r10
    ldi     z2, 0
    sel     bx_i, bx_d, bx_l
    ; bz_d goes to port 0 here, so the port does not read bx_l just before bx_i
    mul.l   t0, bz_d, bx_l
    sqr     t2, bx_i
    sqr     r9, t2
    mul     bz_d, t2, t3
    ; the product of the cross products goes ahead of their sum, so that it enters
    ; the multiplier as soon as t0 is written
    mul     r10, t0, t1
    xor     t5, t0, t1
    sqr     bz_l, t5
    loop    c0, binary_slot

    ; sum of slot 0, then kP is the sum when k_0 is set and (k + 1)P the other point
    mul.l   bx_l, b_px, bz_l
    xor     bx_d, r9, t4
    xor     bx_l, bx_l, r10
    scal    bit
    ldi     z2, 0
    sel     x1, bx_d, bx_l
    sel     z1, bz_d, bz_l
    sel     x2, bx_l, bx_d
    sel     z2, bz_l, bz_d
    end

; y-recovery after the binary ladder (Lopez and Dahab): from kP in x1, z1, (k + 1)P in
; x2, z2, the affine x of P in b_px and its y in y1, leave kP affine in x1, y1 with
; z1 = 1. The call bound is the number of windows of 2^m - 2. x1 is inv_acc, so the
; affine x waits in t1 until the inverse has had its last use.
;
; For k = n - 1 the point (k + 1)P is at infinity, Z2 and so D = x Z1 Z2 are zero, and
; the formula gives (0, y) where -P = (x, x + y) is due. We run the same instructions
; for every k and add e x to both coordinates, with e = 1 + D D^-1 (1 when D is zero,
; since the inversion maps 0 to 0). The choice is made on data, so no branch, address
; or select depends on the scalar.
.routine RtYRecovery
    mov     s2, b_px
    mov     s3, y1
    mul     t0, b_px, z1
    mul     t1, b_px, z2
    mul     t2, z1, z2
    sqr     t3, b_px
    xor     t3, t3, y1
    xor     t0, x1, t0
    xor     t4, x2, t1
    mul     inv_in, b_px, t2
    mul     r10, x1, t1
    mul     t3, t3, t2
    mul     t0, t0, t4
    xor     r9, t0, t3
    call    inv_b

    ; inv_in still holds D, the inversion only reads it
    mul     t1, r10, inv_acc
    mul     t2, inv_in, inv_acc
    xor     t0, s2, t1
    mul     t0, t0, r9
    mul     t3, s2, t2
    mul     t0, t0, inv_acc
    xor     t3, t3, s2
    xor     x1, t1, t3
    xor     t0, t0, s3
    xor     y1, t0, t3
    mov     z1, one_p
    end

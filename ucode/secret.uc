; Mod-n and affine steps of the secret operations

; r = x mod n in x2, from a plain x in x1 below 2^(64 wn). x R^2 / R is x R mod n, and a
; product with 1 takes it out of Montgomery form.
.routine RtSignR
    mul.n   t0, x1, r2_n
    ldi.n   t1, 1
    mul.n   x2, t0, t1
    end

; ECDSA s = (beta k)^-1 (beta e + r (beta d)) mod n in s0, from plain k, beta, e, d and r in
; s0, s1, s2, s3 and x2. beta R times a plain value gives a plain product, so r meets d only
; as beta d. The call bound is the number of windows of n - 2.
.routine RtSignS
    mul.n   t0, s1, r2_n
    mul.n   t1, x2, r2_n
    mul.n   s3, t0, s3
    mul.n   s2, t0, s2
    mul.n   s0, t0, s0
    mul.n   s3, t1, s3
    add.n   s2, s2, s3
    mul.n   inv_in, s0, r2_n
    call    inv_n
    mul.n   s0, s2, inv_acc
    ldi.n   s1, 0
    ldi.n   s3, 0
    end

; Affine x1, y1 in Montgomery form and z1 = one_p from a projective point with Z not 0. The
; call bound is the number of windows of p - 2. inv_in is y1 and inv_acc is x1, so X and Y
; wait in x2 and y2.
.routine RtAffineP
    mov     x2, x1
    mov     y2, y1
    mov     inv_in, z1
    call    inv_p
    mul     y1, y2, inv_acc
    mul     x1, x2, inv_acc
    mov     z1, one_p
    end

; ECDSA verification on binary curves, Lopez-Dahab coordinates (x = X / Z, y = Y / Z^2)

; Curve check of the first point in Lopez-Dahab coordinates: one compare of Y^2 + X Y Z
; (left in t0) with X^3 Z + a X^2 Z^2 + b Z^4 (left in t1). An affine point has z1 = 1.
.routine RtOnCurveB
    sqr     t0, y1
    mul     t1, x1, y1
    sqr     t2, x1
    sqr     t3, z1
    mul     t4, t2, x1
    mul     t5, a_m, t3
    mul     t1, t1, z1
    sqr     t3, t3
    mul     t4, t4, z1
    mul     t5, t5, t2
    mul     t3, b_m, t3
    xor     t0, t0, t1
    xor     t1, t4, t5
    xor     t1, t1, t3
    cmp     t0, t1
    end

; W = G + Q in affine form, for the joint multiplication. G and Q come affine in gx, gy and
; qx, qy, and go to s0, s1 and s2, s3, because the inversion uses gx to qy for its table.
; wz = one_p, or wz = 0 when W is the point at infinity (Q = -G). The call bound is the number
; of windows of 2^m - 2. G = Q takes the doubling slope (x^2 + y) / x, and the rest of the
; formula is the same for both.
.routine RtJointPrepB
    mov     s0, gx
    mov     s1, gy
    mov     s2, qx
    mov     s3, qy
    xor     r11, s0, s2
    xor     r9, s1, s3
    mov     r10, r11
    mov     wz, one_p
    jmp.rnonzero r11, prep_slope
    jmp.rnonzero r9, prep_infinity

    ; G = Q
    mov     r10, s0
    sqr     r9, s0
    xor     r9, r9, s1
prep_slope:
    mov     inv_in, r10
    call    inv_b
    mul     t0, r9, inv_acc
    sqr     t1, t0
    xor     t1, t1, t0
    xor     t1, t1, r11
    xor     wx, t1, a_m
    xor     t2, s0, wx
    mul     t2, t2, t0
    xor     t2, t2, wx
    xor     wy, t2, s1
    end

prep_infinity:
    ldi     wz, 0
    end

; First point = u1 G + u2 Q by Straus-Shamir, after RtJointPrepB, with u1 and u2 taken bit
; by bit from the public pair. The call bound is the bit length of n. Counter 3 is set while
; the accumulator is the point at infinity, which no Lopez-Dahab formula can hold, so an
; addition to it becomes a copy. The result at infinity is (1 : 0 : 0).
.routine RtJointMulB
    scal    pair
    setc    c3, 1
    setc    c0, bound-1
joint_b_bit:
    jmp.nonzero c3, joint_b_load
    call    ld_dbl
    jmp.rnonzero z1, joint_b_pick
    setc    c3, 1

    ; accumulator at infinity, take the picked point as it is
joint_b_load:
    jmp.pair 0, joint_b_next
    jmp.pair 1, joint_b_load_g
    jmp.pair 2, joint_b_load_q
    jmp.rzero wz, joint_b_next
    mov     x1, wx
    mov     y1, wy
    jmp     joint_b_loaded
joint_b_load_g:
    mov     x1, s0
    mov     y1, s1
    jmp     joint_b_loaded
joint_b_load_q:
    mov     x1, s2
    mov     y1, s3
joint_b_loaded:
    mov     z1, one_p
    setc    c3, 0
    jmp     joint_b_next

joint_b_pick:
    jmp.pair 0, joint_b_next
    jmp.pair 1, joint_b_add_g
    jmp.pair 2, joint_b_add_q
    jmp.rzero wz, joint_b_next
    mov     x2, wx
    mov     y2, wy
    jmp     joint_b_add
joint_b_add_g:
    mov     x2, s0
    mov     y2, s1
    jmp     joint_b_add
joint_b_add_q:
    mov     x2, s2
    mov     y2, s3
joint_b_add:
    call    ld_madd
joint_b_next:
    loop    c0, joint_b_bit

    jmp.zero c3, joint_b_done
    mov     x1, one_p
    ldi     y1, 0
    ldi     z1, 0
joint_b_done:
    end

; Doubling in Lopez-Dahab coordinates: Z3 = X^2 Z^2, X3 = X^4 + b Z^4,
; Y3 = b Z^4 Z3 + X3 (a Z3 + Y^2 + b Z^4)
ld_dbl:
    sqr     t0, x1
    sqr     t1, z1
    sqr     t2, t1
    sqr     t3, t0
    mul     z1, t0, t1
    mul     t2, b_m, t2
    sqr     t4, y1
    mul     t5, a_m, z1
    xor     x1, t3, t2
    xor     t4, t4, t2
    xor     t4, t4, t5
    mul     t2, t2, z1
    mul     t4, t4, x1
    xor     y1, t4, t2
    ret

; Mixed addition of the affine point in x2, y2 to the first point (Al-Daboul, Lopez and
; Dahab). A = y2 Z^2 + Y and B = x2 Z + X are zero together when the two points are equal,
; which takes the doubling, and B alone when they are opposite, which sets counter 3.
ld_madd:
    sqr     t0, z1
    mul     t2, x2, z1
    mul     t1, y2, t0
    xor     t2, t2, x1
    xor     t1, t1, y1
    jmp.rzero t2, madd_same_x
    mul     t3, z1, t2
    mul     t4, a_m, t0
    sqr     t5, t2
    sqr     t0, t1
    xor     t4, t4, t3
    mul     t4, t5, t4
    mul     t5, t1, t3
    sqr     z1, t3
    xor     x1, t0, t4
    xor     x1, x1, t5
    mul     t2, x2, z1
    sqr     t0, z1
    xor     t3, x2, y2
    xor     t5, t5, z1
    mul     t3, t3, t0
    xor     t2, t2, x1
    mul     t5, t5, t2
    xor     y1, t5, t3
    ret
madd_same_x:
    jmp.rnonzero t1, madd_infinity
    call    ld_dbl
    jmp.rnonzero z1, madd_done
madd_infinity:
    setc    c3, 1
madd_done:
    ret

; Signature compare on a binary curve: Z with Z (a_zero flags infinity), then x = X / Z
; reduced mod n with r in s1, both plain. The reduction is exact for any x below
; 2^(64 wn), so it holds for every cofactor. The call bound is the number of windows of
; 2^m - 2. The product with 1 takes x out of carry-less Montgomery form, and is x itself on
; the fast path.
.routine RtCompareXB
    cmp     z1, z1
    mov     x2, x1
    mov     inv_in, z1
    call    inv_b
    mul     t0, x2, inv_acc
    ldi     t1, 1
    mul     t0, t0, t1
    ldi.n   t1, 1
    mul.n   t0, t0, r2_n
    mul.n   t0, t0, t1
    cmp.n   t0, s1
    end

; ECDSA verification on prime curves

; s0 = e w, s1 = r w and s2 = w mod n for w = s2^-1, from plain e, r and s in s0, s1, s2.
; The call bound is the number of windows of n - 2.
.routine RtVerifyScalars
    mul.n   inv_in, s2, r2_n
    call    inv_n
    mul.n   s0, s0, inv_acc
    mul.n   s1, s1, inv_acc
    mul.n   s2, inv_acc, inv_one
    end

; First point = u1 G + u2 Q by Straus-Shamir with W = G + Q, u1 and u2 taken bit by bit
; from the public pair. G and Q are affine, and the call bound is the bit length of n.
; With flag 0 (a = -3) the doubling and the additions are written out in the loop, so no
; call, return or copy of W sits between the last product of one step and the first of the
; next. The bit pair is tested while the doubling's last products are still in flight.
.routine RtJointMul
    mov     x1, gx
    mov     y1, gy
    mov     z1, one_p
    mov     x2, qx
    mov     y2, qy
    mov     z2, one_p
    call    point_add
    mov     wx, x1
    mov     wy, y1
    mov     wz, z1

    ; start at infinity
    ldi     x1, 0
    mov     y1, one_p
    ldi     z1, 0
    scal    pair
    setc    c0, bound-1
    jmp.noflag 0, joint_bit

fast_bit:
    ; doubling, a = -3, as in point_dbl up to its last two additions
    mul     t2, z1, z1
fast_rest:
    mul     z3, x1, z1
    mul     t0, x1, x1
    mul     t1, y1, y1
    mul     t3, x1, y1
    mul     t4, y1, z1
    add     t5, t2, t2
    mul     y3, b_m, t2
    add     t2, t2, t5
    add     z3, z3, z3
    mul     x2, b_m, z3
    add     t3, t3, t3
    add     t4, t4, t4
    add     t5, t0, t0
    add     t5, t5, t0
    sub     t5, t5, t2
    mul     y2, t4, t1
    sub     y3, y3, z3
    add     x3, y3, y3
    add     y3, x3, y3
    sub     x3, t1, y3
    add     y3, t1, y3
    mul     y3, x3, y3
    mul     x3, x3, t3
    sub     x2, x2, t2
    sub     x2, x2, t0
    add     t0, x2, x2
    add     x2, x2, t0
    mul     t5, t5, x2
    mul     t4, t4, x2
    add     y2, y2, y2
    add     z1, y2, y2
    jmp.pair 3, fast_w
    jmp.pair 0, fast_none
    jmp.pair 1, fast_g
    mov     x2, qx
    mov     y2, qy
    jmp     fast_summand
fast_g:
    mov     x2, gx
    mov     y2, gy
fast_summand:
    mov     z2, one_p
    sub     x1, x3, t4
    add     y1, y3, t5
    call    point_add
    loop    c0, fast_bit
    end
fast_none:
    sub     x1, x3, t4
    add     y1, y3, t5
    loop    c0, fast_bit
    end

fast_w:
    ; addition of W, a = -3, as in point_add with W read in place of the second point
    mul     t2, z1, wz
    add     z3, wy, wz
    sub     x1, x3, t4
    add     y1, y3, t5
    add     x3, x1, z1
    add     y3, wx, wz
    mul     t0, x1, wx
    mul     x3, x3, y3
    add     t3, x1, y1
    add     t4, wx, wy
    add     t5, y1, z1
    mul     t1, y1, wy
    mul     t3, t3, t4
    mul     t4, t5, z3
    add     y3, t0, t2
    mul     z3, b_m, t2
    sub     y3, x3, y3
    mul     x2, b_m, y3
    add     t5, t0, t1
    sub     t3, t3, t5
    add     t5, t1, t2
    sub     t4, t4, t5
    sub     x3, y3, z3
    add     z3, x3, x3
    add     x3, x3, z3
    sub     z3, t1, x3
    add     x3, t1, x3
    add     y2, t2, t2
    add     t2, y2, t2
    add     y2, t0, t0
    add     y2, y2, t0
    sub     y2, y2, t2
    mul     z2, x3, z3
    mul     x1, t3, x3
    mul     z1, t4, z3
    mul     t3, t3, y2
    sub     x2, x2, t2
    sub     x2, x2, t0
    add     y3, x2, x2
    add     y3, y3, x2
    mul     t4, t4, y3
    mul     y2, y2, y3
    add     z1, z1, t3
    loop    c0, fast_after_w
    sub     x1, x1, t4
    add     y1, z2, y2
    end

    ; the doubling after an addition of W finishes x1 and y1 behind its first product
fast_after_w:
    mul     t2, z1, z1
    sub     x1, x1, t4
    add     y1, z2, y2
    jmp     fast_rest

joint_bit:
    call    point_dbl
    jmp.pair 0, joint_next
    jmp.pair 1, joint_g
    jmp.pair 2, joint_q
    mov     x2, wx
    mov     y2, wy
    mov     z2, wz
    jmp     joint_add
joint_g:
    mov     x2, gx
    mov     y2, gy
    mov     z2, one_p
    jmp     joint_add
joint_q:
    mov     x2, qx
    mov     y2, qy
    mov     z2, one_p
joint_add:
    call    point_add
joint_next:
    loop    c0, joint_bit
    end

; Projective on-curve check of the first point: one compare of Y^2 Z (left in t0) with
; X^3 + a X Z^2 + b Z^3 (left in t1), equal when the point lies on the curve.
.routine RtOnCurveP
    mul     t0, y1, y1
    mul     t1, x1, x1
    mul     t2, z1, z1
    mul     t0, t0, z1
    mul     t3, a_m, t2
    mul     t4, b_m, t2
    add     t1, t1, t3
    mul     t1, t1, x1
    mul     t4, t4, z1
    add     t1, t1, t4
    cmp     t0, t1
    end

; Signature compare of the first point's X with (r + j n) Z for r in s1 and n in s2,
; both plain. The call bound is the largest j with j n below p. The compares are, in
; order: Z with Z (a_zero flags infinity), X with r Z, and for every j from 1 to the
; bound, r with p - j n (less when r + j n is below p) and then X with (r + j n) Z.
.routine RtCompareX
    cmp     z1, z1
    mul     t0, s1, r2_p
    mul     t1, s2, r2_p
    ldi     t2, 0
    mul     t3, t0, z1
    cmp     x1, t3
    setc    c1, bound
    jmp.zero c1, compare_done
    setc    c1, bound-1
compare_next:
    sub     t2, t2, s2
    add     t0, t0, t1
    mul     t3, t0, z1
    cmp     s1, t2
    cmp     x1, t3
    loop    c1, compare_next
compare_done:
    end

; Signature compare through the affine x, for a field bound of 5 n or more: Z with Z (a_zero
; flags infinity), then x = X / Z out of Montgomery form, reduced mod n and compared with r
; in s1. The call bound is the number of windows of p - 2. The reduction is exact for any x
; below 2^(64 wn).
.routine RtCompareXA
    cmp     z1, z1
    mov     x2, x1
    mov     inv_in, z1
    call    inv_p
    mul     t0, x2, inv_acc
    ldi     t1, 1
    mul     t0, t0, t1
    ldi.n   t1, 1
    mul.n   t0, t0, r2_n
    mul.n   t0, t0, t1
    cmp.n   t0, s1
    end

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

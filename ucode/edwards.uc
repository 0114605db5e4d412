; Twisted Edwards curves a x^2 + y^2 = 1 + d x^2 y^2 in extended coordinates (X : Y : Z : T),
; with the unified addition and doubling of Hisil, Wong, Carter and Dawson. Call flag 0 means
; a = -1. The addition takes its second point as (Y - X, Y + X, Z, 2 d T) and always works with
; 2 d, so both variants produce 2 E, 2 F, 2 G and 2 H and the result is scaled by 4.

; Ladder registers
.equ sum_x   r9
.equ sum_y   r10
.equ sum_z   r11
.equ sum_t   r12
.equ dbl_x   r13
.equ dbl_y   r14
.equ dbl_z   r15
.equ dbl_t   r16
.equ pick_x  r17
.equ pick_y  r18
.equ pick_z  r19
.equ add_u1  r20
.equ add_v1  r21
.equ add_u2  r22
.equ add_v2  r23
.equ add_c   r24
.equ add_d   r25
.equ add_h   r26
.equ dbl_w   r27
.equ dbl_h   r30

; Summands of the joint multiplication, each as (Y - X, Y + X, 2 d T). W keeps its Z in z2.
.equ g_minus r17
.equ g_plus  r18
.equ g_kt    r19
.equ q_minus r20
.equ q_plus  r21
.equ q_kt    r22
.equ w_minus r23
.equ w_plus  r24
.equ w_kt    r27

; Plain extended addition and doubling of the first point, for tests and the step tables
.routine RtPointAddE
    sub     t0, y2, x2
    add     y2, y2, x2
    mov     x2, t0
    mul     et2, d2_m, et2
    call    ed_add
    end

.routine RtPointDblE
    call    ed_dbl
    end

; first point (x1, y1, z1, et1) += second point (x2 = Y - X, y2 = Y + X, z2, et2 = 2 d T).
; ed_add_mixed takes Z2 = 1 and ignores z2. x2 and y2 are clobbered when a is not -1. Z comes
; out first and T last, because the doubling that follows needs Z first and T not at all.
ed_add_mixed:
    mov     t3, z1
    jmp     ed_add_body
ed_add:
    mul     t3, z1, z2
ed_add_body:
    mul     t2, et1, et2
    sub     t0, y1, x1
    add     t1, y1, x1
    mul     t0, t0, x2
    mul     t1, t1, y2
    add     t3, t3, t3
    sub     t4, t3, t2
    add     t3, t3, t2
    mul     z1, t4, t3
    jmp.noflag 0, ed_add_general
    add     t2, t1, t0
ed_add_tail:
    sub     t0, t1, t0
    mul     x1, t0, t4
    mul     y1, t3, t2
    mul     et1, t0, t2
    ret

    ; 2 H = 2 B - 2 a A, with 2 A = X1 (y2 + x2) - X1 (y2 - x2)
ed_add_general:
    mul     y2, x1, y2
    mul     x2, x1, x2
    add     t2, t1, t0
    sub     y2, y2, x2
    mul     x2, a_m, y2
    add     y2, y2, x2
    sub     t2, t2, y2
    jmp     ed_add_tail

; first point = 2 first point, from (x1, y1, z1), with et1 written. F and H come out negated,
; which scales the result by -1. Z and T come out first for the addition that follows, and
; F' = C - G is formed as (C + A) - B, so that it waits for B by one step only.
ed_dbl:
    mul     t3, z1, z1
    mul     t1, x1, x1
    mul     t2, y1, y1
    add     t0, x1, y1
    mul     t0, t0, t0
    jmp.noflag 0, ed_dbl_general
    add     t3, t3, t3
    add     t3, t3, t1
    sub     t4, t2, t1
    sub     t3, t3, t2
    mul     z1, t3, t4
    add     t1, t1, t2
    sub     t0, t0, t1
ed_dbl_tail:
    mul     et1, t0, t1
    mul     x1, t0, t3
    mul     y1, t4, t1
    ret

ed_dbl_general:
    mul     t4, a_m, t1
    add     t1, t1, t2
    sub     t0, t0, t1
    sub     t1, t2, t4
    add     t4, t2, t4
    add     t3, t3, t3
    sub     t3, t3, t4
    mul     z1, t3, t4
    jmp     ed_dbl_tail

; Montgomery ladder with the prime ladder's structure: the last sum L and the last double D
; are never swapped, each slot doubles L or D picked by a masked select on k_i XOR k_i+1 and
; adds L and D, and the result is picked by k_0. The input point comes projective in x1, y1,
; z1 with lambda in z2, and the ladder starts from L = (lambda X Z : lambda Y Z : lambda Z^2 :
; lambda X Y) and D = (0 : lambda : lambda : 0). s0, s1 and s3 are kept.
.routine RtLadderEdwards
    call    edwards_ladder
    end

edwards_ladder:
    mul     add_u1, x1, z2
    mul     add_v1, y1, z2
    mul     add_c, z1, z2
    mov     dbl_y, z2
    mov     dbl_z, z2
    ldi     dbl_x, 0
    ldi     dbl_t, 0
    mul     sum_x, add_u1, z1
    mul     sum_y, add_v1, z1
    mul     sum_z, add_c, z1
    mul     sum_t, add_u1, y1
    scal    ladder
    setc    c0, bound-1
edwards_slot:
    ldi     pick_z, 0
    ldi     pick_x, 0
    ldi     pick_y, 0
    ; Every read of a select result is separated from the reads of its inputs by one
    ; instruction that reads other registers on both ports, so that neither read port
    ; flips no bits for one of the bit values
    mul     add_d, sum_z, dbl_z
    sel     pick_z, dbl_z, sum_z
    mul     add_c, sum_t, dbl_t
    mul     pick_z, pick_z, pick_z
    sel     pick_x, dbl_x, sum_x
    sel     pick_y, dbl_y, sum_y
    mul     y1, pick_x, pick_x
    add     dbl_w, pick_x, pick_y
    mul     pick_y, pick_y, pick_y
    mul     add_c, d2_m, add_c
    sub     add_u1, sum_y, sum_x
    add     add_v1, sum_y, sum_x
    sub     add_u2, dbl_y, dbl_x
    add     add_v2, dbl_y, dbl_x
    mul     add_u1, add_u1, add_u2
    mul     add_v1, add_v1, add_v2
    mul     dbl_w, dbl_w, dbl_w
    jmp.noflag 0, edwards_general_doubling

    ; doubling, a = -1, with F and H negated and A in y1
    add     dbl_h, y1, pick_y
    sub     pick_x, pick_y, y1
edwards_doubling_tail:
    add     pick_z, pick_z, pick_z
    sub     pick_z, pick_z, pick_x
    mul     dbl_z, pick_z, pick_x
    mul     dbl_y, pick_x, dbl_h

    ; sum, 2 F in x1
    add     add_d, add_d, add_d
    sub     x1, add_d, add_c
    add     add_d, add_d, add_c
    mul     sum_z, x1, add_d
    add     add_h, add_v1, add_u1
    jmp.noflag 0, edwards_general_sum
edwards_sum_tail:
    sub     add_u1, add_v1, add_u1
    mul     sum_t, add_u1, add_h
    sub     dbl_w, dbl_w, dbl_h
    mul     dbl_x, dbl_w, pick_z
    mul     dbl_t, dbl_w, dbl_h
    mul     sum_x, add_u1, x1
    mul     sum_y, add_d, add_h
    loop    c0, edwards_slot

    ; the sum when k_0 is set
    scal    bit
    ldi     x1, 0
    ldi     y1, 0
    ldi     z1, 0
    sel     x1, dbl_x, sum_x
    sel     y1, dbl_y, sum_y
    sel     z1, dbl_z, sum_z
    ret

    ; a D = a A by a product, 2 A = X1 (y2 + x2) - X1 (y2 - x2) for the sum. dbl_w is left at
    ; S - A - D, so that the shared step S - H' gives E.
edwards_general_doubling:
    mul     dbl_h, a_m, y1
    mul     add_v2, sum_x, add_v2
    mul     add_u2, sum_x, add_u2
    sub     dbl_w, dbl_w, y1
    sub     dbl_w, dbl_w, dbl_h
    add     pick_x, pick_y, dbl_h
    sub     dbl_h, pick_y, dbl_h
    jmp     edwards_doubling_tail

edwards_general_sum:
    sub     add_v2, add_v2, add_u2
    mul     add_u2, a_m, add_v2
    add     add_v2, add_v2, add_u2
    sub     add_h, add_h, add_v2
    jmp     edwards_sum_tail

; Straus-Shamir S G - k A with W = G + (-A), S in u1 and k in u2 of the public pair. G and A
; are affine in gx, gy and qx, qy, and the call bound is the bit length of n.
.routine RtJointMulE
    mov     x1, gx
    mov     y1, gy
    mov     z1, one_p
    mul     et1, gx, gy
    mul     w_kt, qx, qy
    sub     t4, qy, qx
    sub     g_minus, gy, gx
    add     g_plus, gy, gx
    mul     g_kt, d2_m, et1
    add     q_minus, qy, qx
    mov     q_plus, t4
    mul     w_kt, d2_m, w_kt
    ldi     t4, 0
    sub     q_kt, t4, w_kt
    mov     x2, q_minus
    mov     y2, q_plus
    mov     et2, q_kt
    call    ed_add_mixed
    sub     w_minus, y1, x1
    add     w_plus, y1, x1
    mov     z2, z1
    mul     w_kt, d2_m, et1

    ; start at the identity
    ldi     x1, 0
    mov     y1, one_p
    mov     z1, one_p
    ldi     et1, 0
    scal    pair
    setc    c0, bound-1
joint_bit_e:
    call    ed_dbl
    jmp.pair 0, joint_next_e
    jmp.pair 1, joint_g_e
    jmp.pair 2, joint_q_e
    mov     x2, w_minus
    mov     y2, w_plus
    mov     et2, w_kt
    call    ed_add
    jmp     joint_next_e
joint_g_e:
    mov     x2, g_minus
    mov     y2, g_plus
    mov     et2, g_kt
    call    ed_add_mixed
    jmp     joint_next_e
joint_q_e:
    mov     x2, q_minus
    mov     y2, q_plus
    mov     et2, q_kt
    call    ed_add_mixed
joint_next_e:
    loop    c0, joint_bit_e
    end

; Projective on-curve check: one compare of (a X^2 + Y^2) Z^2 (left in t0) with Z^4 + d X^2 Y^2
; (left in t1). x1, y1, z1, r18 to r31 are kept.
.routine RtOnCurveE
    mul     t0, x1, x1
    mul     t1, y1, y1
    mul     t2, z1, z1
    mul     t3, a_m, t0
    mul     t4, t0, t1
    mul     t5, t2, t2
    add     t3, t3, t1
    mul     t4, d_m, t4
    mul     t0, t3, t2
    add     t1, t5, t4
    cmp     t0, t1
    end

; Identity test: X with itself (a_zero when X is 0), then Y with Z
.routine RtIdentityE
    cmp     x1, x1
    cmp     y1, z1
    end

; Verification compare of the joint result in x1, y1, z1 with R, affine in s0, s1. Without
; flag 1 the compares are X with Rx Z and Y with Ry Z. With flag 1 the routine forms P - R,
; multiplies it by h on the ladder (scalar register loaded with h and 0, call bound bitlen(h)),
; and compares X with itself (a_zero when X is 0) and Y with Z.
.routine RtCompareE
    jmp.flag 1, compare_cofactored
    mul     t0, s0, z1
    mul     t1, s1, z1
    cmp     x1, t0
    cmp     y1, t1
    end

compare_cofactored:
    mul     et1, x1, y1
    mul     x1, x1, z1
    mul     y1, y1, z1
    mul     z1, z1, z1
    mul     t5, s0, s1
    add     x2, s1, s0
    sub     y2, s1, s0
    mul     t5, d2_m, t5
    ldi     t4, 0
    sub     et2, t4, t5
    call    ed_add_mixed
    mov     z2, one_p
    call    edwards_ladder
    cmp     x1, x1
    cmp     y1, z1
    end

; Euler's criterion on a and d: two compares, a^((p - 1) / 2) with one_p and d^((p - 1) / 2)
; with p - one_p. The call bound is the number of windows of p.
.routine RtEulerE
    mov     inv_in, a_m
    call    euler_power
    mov     x2, inv_acc
    mov     inv_in, d_m
    call    euler_power
    ldi     y2, 0
    sub     y2, y2, one_p
    cmp     x2, one_p
    cmp     inv_acc, y2
    end

; inv_acc = inv_in^((p - 1) / 2), as inv_acc^((p - 3) / 2) by windows and one product more
euler_power:
    mov     r12, one_p
    mov     r13, inv_in
    mul     r14, r13, r13
    mul     r15, r14, r13
    mul     r16, r15, r13
    mul     r17, r16, r13
    mul     r18, r17, r13
    mul     r19, r18, r13
    mul     r20, r19, r13
    mul     r21, r20, r13
    mul     r22, r21, r13
    mul     r23, r22, r13
    mul     r24, r23, r13
    mul     r25, r24, r13
    mul     r26, r25, r13
    mul     r27, r26, r13
    mov     inv_acc, one_p
    scal    exph
    setc    c0, bound-1
euler_window:
    mul     inv_acc, inv_acc, inv_acc
    mul     inv_acc, inv_acc, inv_acc
    mul     inv_acc, inv_acc, inv_acc
    mul     inv_acc, inv_acc, inv_acc
    mul     inv_acc, inv_acc, inv_tab+win
    loop    c0, euler_window
    mul     inv_acc, inv_acc, r13
    ret

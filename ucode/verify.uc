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

; Fermat inversion by fixed 4-bit windows of the public exponent p - 2, n - 2 or, on a
; binary field, 2^m - 2. inv_acc = inv_in^-1, in Montgomery form on prime fields. The call
; bound is the number of windows, and leading zero windows only square the one.

.routine RtInvP
    call    inv_p
    end

.routine RtInvN
    call    inv_n
    end

inv_p:
    jmp.binary inv_b
    ldi     inv_one, 1
    mul     r12, r2_p, inv_one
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
    mov     inv_acc, r12
    scal    expp
    setc    c0, bound-1
inv_p_window:
    mul     inv_acc, inv_acc, inv_acc
    mul     inv_acc, inv_acc, inv_acc
    mul     inv_acc, inv_acc, inv_acc
    mul     inv_acc, inv_acc, inv_acc
    mul     inv_acc, inv_acc, inv_tab+win
    loop    c0, inv_p_window
    ret

inv_n:
    ldi.n   inv_one, 1
    mul.n   r12, r2_n, inv_one
    mov.n   r13, inv_in
    mul.n   r14, r13, r13
    mul.n   r15, r14, r13
    mul.n   r16, r15, r13
    mul.n   r17, r16, r13
    mul.n   r18, r17, r13
    mul.n   r19, r18, r13
    mul.n   r20, r19, r13
    mul.n   r21, r20, r13
    mul.n   r22, r21, r13
    mul.n   r23, r22, r13
    mul.n   r24, r23, r13
    mul.n   r25, r24, r13
    mul.n   r26, r25, r13
    mul.n   r27, r26, r13
    mov.n   inv_acc, r12
    scal    expn
    setc    c0, bound-1
inv_n_window:
    mul.n   inv_acc, inv_acc, inv_acc
    mul.n   inv_acc, inv_acc, inv_acc
    mul.n   inv_acc, inv_acc, inv_acc
    mul.n   inv_acc, inv_acc, inv_acc
    mul.n   inv_acc, inv_acc, inv_tab+win
    loop    c0, inv_n_window
    ret

; Binary fields square in the ALU, or on the multiplier in carry-less Montgomery mode
inv_b:
    mov     r12, one_p
    mov     r13, inv_in
    sqr     r14, r13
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
    scal    expp
    setc    c0, bound-1
inv_b_window:
    sqr     inv_acc, inv_acc
    sqr     inv_acc, inv_acc
    sqr     inv_acc, inv_acc
    sqr     inv_acc, inv_acc
    mul     inv_acc, inv_acc, inv_tab+win
    loop    c0, inv_b_window
    ret

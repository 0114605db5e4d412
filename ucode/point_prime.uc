; Complete projective addition and doubling on prime curves (Renes, Costello and Batina).
; Call flag 0 selects the a = -3 formulas. Both routines clobber the second point.
; The a = -3 versions are reordered so that products of one level issue back to back
; and the ALU steps fill the multiplier's latency. They write the result straight into
; the first point once every read of it has issued. The general versions keep the
; published order and copy the result back from x3, y3, z3.

.routine RtPointAdd
    call    point_add
    end

.routine RtPointDbl
    call    point_dbl
    end

; first point = first point + second point
point_add:
    jmp.noflag 0, add_general
    add     x3, x1, z1
    add     y3, x2, z2
    mul     t2, z1, z2
    mul     t0, x1, x2
    mul     x3, x3, y3
    add     t3, x1, y1
    add     t4, x2, y2
    add     t5, y1, z1
    add     z3, y2, z2
    mul     t1, y1, y2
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
    sub     x1, x1, t4
    add     y1, z2, y2
    ret

add_general:
    mul     t0, x1, x2
    mul     t1, y1, y2
    mul     t2, z1, z2
    add     t3, x1, y1
    add     t4, x2, y2
    mul     t3, t3, t4
    add     t4, t0, t1
    sub     t3, t3, t4
    add     t4, x1, z1
    add     t5, x2, z2
    mul     t4, t4, t5
    add     t5, t0, t2
    sub     t4, t4, t5
    add     t5, y1, z1
    add     x3, y2, z2
    mul     t5, t5, x3
    add     x3, t1, t2
    sub     t5, t5, x3
    mul     z3, a_m, t4
    mul     x3, b3_m, t2
    add     z3, x3, z3
    sub     x3, t1, z3
    add     z3, t1, z3
    mul     y3, x3, z3
    add     t1, t0, t0
    add     t1, t1, t0
    mul     t2, a_m, t2
    mul     t4, b3_m, t4
    add     t1, t1, t2
    sub     t2, t0, t2
    mul     t2, a_m, t2
    add     t4, t4, t2
    mul     t0, t1, t4
    add     y3, y3, t0
    mul     t0, t5, t4
    mul     x3, t3, x3
    sub     x3, x3, t0
    mul     t0, t3, t1
    mul     z3, t5, z3
    add     z3, z3, t0
    jmp     point_copy

; first point = 2 first point
point_dbl:
    jmp.noflag 0, dbl_general
    mul     t2, z1, z1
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
    sub     x1, x3, t4
    add     y1, y3, t5
    ret

dbl_general:
    mul     t0, x1, x1
    mul     t1, y1, y1
    mul     t2, z1, z1
    mul     t3, x1, y1
    add     t3, t3, t3
    mul     z3, x1, z1
    add     z3, z3, z3
    mul     x3, a_m, z3
    mul     y3, b3_m, t2
    add     y3, x3, y3
    sub     x3, t1, y3
    add     y3, t1, y3
    mul     y3, x3, y3
    mul     x3, t3, x3
    mul     z3, b3_m, z3
    mul     t2, a_m, t2
    sub     t3, t0, t2
    mul     t3, a_m, t3
    add     t3, t3, z3
    add     z3, t0, t0
    add     t0, z3, t0
    add     t0, t0, t2
    mul     t0, t0, t3
    add     y3, y3, t0
    mul     t2, y1, z1
    add     t2, t2, t2
    mul     t0, t2, t3
    sub     x3, x3, t0
    mul     z3, t2, t1
    add     z3, z3, z3
    add     z3, z3, z3

point_copy:
    mov     x1, x3
    mov     y1, y3
    mov     z1, z3
    ret

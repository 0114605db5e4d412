; Conversions, products and moves

; x1, y1, z1 into Montgomery form mod p
.routine RtToMontP
    mul     x1, x1, r2_p
    mul     y1, y1, r2_p
    mul     z1, z1, r2_p
    end

; x1, y1, z1 out of Montgomery form mod p
.routine RtFromMontP
    ldi     t0, 1
    mul     x1, x1, t0
    mul     y1, y1, t0
    mul     z1, z1, t0
    end

; s0, s1, s2 into Montgomery form mod n
.routine RtToMontN
    mul.n   s0, s0, r2_n
    mul.n   s1, s1, r2_n
    mul.n   s2, s2, r2_n
    end

; s0, s1, s2 out of Montgomery form mod n
.routine RtFromMontN
    ldi     t0, 1
    mul.n   s0, s0, t0
    mul.n   s1, s1, t0
    mul.n   s2, s2, t0
    end

; s0 = s1 s2 / R mod p
.routine RtMulP
    mul     s0, s1, s2
    end

; s0 = s1 s2 / R mod n
.routine RtMulN
    mul.n   s0, s1, s2
    end

; second point = first point
.routine RtMove
    mov     x2, x1
    mov     y2, y1
    mov     z2, z1
    end

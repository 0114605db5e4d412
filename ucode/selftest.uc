; Sequencer self-test: loops, nested calls, a ladder select and a flag branch.
; Per bit i from bound - 1 down to 0:
;   s0 = (k_i XOR k_i+1) ? s0 + s2 : s0 s1 / R,  s1 = s1 s1 / R,  s2 = s2 - 3
; and at the end s3 = 2 s0 if call flag 0 is set, else s0.
.routine RtSelfTest
    scal    ladder
    setc    c0, bound-1
    ldi     t0, 3
selftest_bit:
    mul     t1, s0, s1
    add     t2, s0, s2
    sel     s0, t1, t2
    call    selftest_outer
    loop    c0, selftest_bit
    sync
    jmp.flag 0, selftest_double
    mov     s3, s0
    end
selftest_double:
    dbl     s3, s0
    end

selftest_outer:
    call    selftest_inner
    sub     s2, s2, t0
    ret

selftest_inner:
    mul     s1, s1, s1
    ret

; Register allocation shared by every routine

; Curve constants, loaded by ipk_proto at curve set-up
.equ one_p  r0          ; R mod p, or 1 on binary curves
.equ a_m    r1          ; a R mod p
.equ b_m    r2          ; b R mod p
.equ b3_m   r3          ; 3 b R mod p
.equ r2_p   r4          ; R^2 mod p
.equ r2_n   r5          ; R^2 mod n

; Point arguments, projective, Montgomery form
.equ x1     r6
.equ y1     r7
.equ z1     r8
.equ x2     r9
.equ y2     r10
.equ z2     r11

; Temporaries, clobbered by every routine
.equ t0     r12
.equ t1     r13
.equ t2     r14
.equ t3     r15
.equ t4     r16
.equ t5     r17

; Joint multiplication points
.equ gx     r18
.equ gy     r19
.equ qx     r20
.equ qy     r21
.equ wx     r22
.equ wy     r23
.equ wz     r24

; Results of the point formulas before they are copied back
.equ x3     r25
.equ y3     r26
.equ z3     r27

; T = X Y / Z of the extended Edwards coordinates (X : Y : Z : T)
.equ et1    r25
.equ et2    r26
.equ d_m    r2          ; d R mod p on Edwards curves
.equ d2_m   r3          ; 2 d R mod p on Edwards curves

; Scalar and mod-n arguments, kept by every routine that does not name them
.equ s0     r28
.equ s1     r29
.equ s2     r30
.equ s3     r31

; Fermat inversion, table x^0 .. x^15 in r12 .. r27
.equ inv_acc  r6
.equ inv_in   r7
.equ inv_one  r8
.equ inv_tab  r12

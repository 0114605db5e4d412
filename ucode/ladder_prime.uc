; Montgomery ladder on prime curves with the complete formulas. The slot keeps the last
; sum (lx, ly, lz) and the last double (dx, dy, dz) and never swaps them. It doubles
; the sum or the double, chosen by a masked select on k_i XOR k_i+1, and adds the two.
; The point comes in x1, y1, z1, the call bound is the slot count, and the result
; goes to x1, y1, z1.

.equ lx r18
.equ ly r19
.equ lz r20
.equ dx r21
.equ dy r22
.equ dz r23
.equ nx r28
.equ ny r29
.equ nz r30

.routine RtLadderPrime
    mov     lx, x1
    mov     ly, y1
    mov     lz, z1
    ldi     dx, 0
    mov     dy, one_p
    ldi     dz, 0
    scal    ladder
    setc    c0, bound-1
ladder_slot:
    sel     x1, dx, lx
    sel     y1, dy, ly
    sel     z1, dz, lz
    call    point_dbl
    mov     nx, x1
    mov     ny, y1
    mov     nz, z1
    mov     x1, lx
    mov     y1, ly
    mov     z1, lz
    mov     x2, dx
    mov     y2, dy
    mov     z2, dz
    call    point_add
    mov     lx, x1
    mov     ly, y1
    mov     lz, z1
    mov     dx, nx
    mov     dy, ny
    mov     dz, nz
    loop    c0, ladder_slot

    ; result is the sum when k_0 is set
    scal    bit
    sel     x1, dx, lx
    sel     y1, dy, ly
    sel     z1, dz, lz
    end

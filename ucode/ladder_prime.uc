; Montgomery ladder on prime curves with the complete formulas. The slot keeps the last
; sum (lx, ly, lz) and the last double (dx, dy, dz) and never swaps them. It doubles
; the sum or the double, chosen by a masked select on k_i XOR k_i+1, and adds the two.
; The affine point comes in x1, y1 with a nonzero random lambda in z1, the call bound is the
; slot count, and the result goes to x1, y1, z1. s0 and s1 are kept.

.equ lx r18
.equ ly r19
.equ lz r20
.equ dx r21
.equ dy r22
.equ dz r23
.equ nx r24
.equ ny r30
.equ nz r31

.routine RtLadderPrime
    ; start from (lambda x : lambda y : lambda) and the point at infinity
    mul     lx, x1, z1
    mul     ly, y1, z1
    mul     lz, one_p, z1
    ldi     dx, 0
    mov     dy, lz
    ldi     dz, 0
    scal    ladder
    setc    c0, bound-1
ladder_slot:
    ; x1 still holds the sum, so it is cleared first; otherwise the select would flip no
    ; bits of x1 for one bit value and about half of them for the other
    ldi     x1, 0
    ldi     y1, 0
    ldi     z1, 0
    ; y1 is selected last because the doubling starts by reading z1 or x1 on both read
    ; ports, and a port that reads a select input and then its result flips no bits for
    ; one of the bit values
    sel     x1, dx, lx
    sel     z1, dz, lz
    sel     y1, dy, ly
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
    ldi     x1, 0
    ldi     y1, 0
    ldi     z1, 0
    sel     x1, dx, lx
    sel     y1, dy, ly
    sel     z1, dz, lz
    end

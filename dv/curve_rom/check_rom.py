#!/usr/bin/env python3
"""Check the curve ROM against `openssl ecparam`, edwards25519 against the interface specification
and OpenSSL's Ed25519 and X25519 keys and signatures, and recompute the derived constants."""
import hashlib
import os
import re
import subprocess
import sys
import tempfile

CURVES = {
    "CurveP256": "prime256v1",
    "CurveP224": "secp224r1",
    "CurveB233": "sect233r1",
    "CurveB283": "sect283r1",
}
EDWARDS = {"CurveEd25519": "edwards25519"}
INTERFACE = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "doc", "interface.rst")
ITEMS = [
    "CurveItemP", "CurveItemN", "CurveItemA", "CurveItemB", "CurveItemGx", "CurveItemGy",
    "CurveItemCofactor", "CurveItemOneP", "CurveItemR2P", "CurveItemR2N", "CurveItemAMont",
    "CurveItemBMont", "CurveItemB3Mont", "CurveItemGxMont", "CurveItemGyMont", "CurveItemPInv",
    "CurveItemNInv", "CurveItemOneN",
]

passed = 0
failed = 0


def check(condition, what):
    global passed, failed
    if condition:
        passed += 1
    else:
        failed += 1
        print(f"FAIL {what}")


def gf2_mul(x, y):
    product = 0
    while y:
        if y & 1:
            product ^= x
        x <<= 1
        y >>= 1
    return product


def gf2_mod(x, f):
    degree = f.bit_length() - 1
    while x.bit_length() - 1 >= degree:
        x ^= f << (x.bit_length() - 1 - degree)
    return x


def read_rom(path):
    text = open(path).read()
    words = {}
    for curve, item, index, value in re.findall(
            r"\{(\w+),\s*(\w+),\s*4'd(\d+)\}\s*:\s*word_o\s*=\s*64'h([0-9a-f_]+);", text):
        key = (curve, item)
        words[key] = words.get(key, 0) | int(value.replace("_", ""), 16) << (64 * int(index))
    modes = {}
    for curve, body in re.findall(r"(Curve\w+)\s*:\s*begin(.*?)end", text, re.S):
        fields = dict(re.findall(r"mode_o\.(\w+)\s*=\s*(?:\d+'[bd])?(\w+);", body))
        header = re.search(r"header_o\s*=\s*64'h([0-9a-f_]+);", body)
        fields["header"] = int(header.group(1).replace("_", ""), 16) if header else None
        modes[curve] = fields
    return words, modes


def ecparam(name):
    text = subprocess.run(
        ["openssl", "ecparam", "-name", name, "-param_enc", "explicit", "-text", "-noout"],
        check=True, capture_output=True, text=True).stdout
    values = {}
    label = None
    for line in text.splitlines():
        match = re.match(r"^(\w[\w ()]*):\s*(.*)$", line)
        if match and not line.startswith(" "):
            label = match.group(1).strip()
            rest = match.group(2).strip()
            small = re.match(r"(\d+) \(0x[0-9a-f]+\)", rest)
            values[label] = int(small.group(1)) if small else ""
            if small:
                label = None
            elif rest:
                values[label] = rest
        elif label and line.startswith(" "):
            values[label] += line.strip()
    def number(key):
        value = values[key]
        return value if isinstance(value, int) else int(value.replace(":", ""), 16)
    params = {"binary": values["Field Type"] == "characteristic-two-field"}
    params["p"] = number("Polynomial" if params["binary"] else "Prime")
    params["a"] = number("A")
    params["b"] = number("B")
    generator = values["Generator (uncompressed)"].replace(":", "")
    assert generator.startswith("04")
    size = (len(generator) - 2) // 2
    params["gx"] = int(generator[2:2 + size], 16)
    params["gy"] = int(generator[2 + size:], 16)
    params["n"] = number("Order")
    params["h"] = number("Cofactor")
    return params


def spec_edwards25519():
    """p, n and h of edwards25519 as the interface specification states them"""
    text = " ".join(open(INTERFACE).read().split())
    found = re.search(r"p = 2\^(\d+) - (\d+), a = -1, d = -121665 / 121666 mod p, the base point with "
                      r"y = 4 / 5 mod p and x even, n = 2\^(\d+) \+ (\d+) and h = (\d+)\.", text)
    check(found is not None, "edwards25519 parameters in the interface specification")
    if found is None:
        return None
    values = [int(group) for group in found.groups()]
    return {"p": 2**values[0] - values[1], "n": 2**values[2] + values[3], "h": values[4]}


class Edwards:
    """Affine arithmetic on a x^2 + y^2 = 1 + d x^2 y^2, complete when a is a square and d is not"""

    def __init__(self, p, a, d):
        self.p, self.a, self.d = p, a, d

    def add(self, first, second):
        p = self.p
        (x1, y1), (x2, y2) = first, second
        t = self.d * x1 * x2 * y1 * y2 % p
        x3 = (x1 * y2 + y1 * x2) * pow(1 + t, -1, p) % p
        y3 = (y1 * y2 - self.a * x1 * x2) * pow(1 - t, -1, p) % p
        return x3, y3

    def mul(self, k, point):
        result = (0, 1)
        for bit in bin(k)[2:]:
            result = self.add(result, result)
            if bit == "1":
                result = self.add(result, point)
        return result

    def on_curve(self, point):
        x, y = point
        return (self.a * x * x + y * y - 1 - self.d * x * x * y * y) % self.p == 0


def openssl_key(oid, private):
    """Public key of a raw 32-byte Ed25519 or X25519 private key, from openssl pkey"""
    prefix = bytes.fromhex("302e020100300506032b65") + bytes([oid]) + bytes.fromhex("04220420")
    der = subprocess.run(["openssl", "pkey", "-inform", "DER", "-pubout", "-outform", "DER"],
                         input=prefix + private, check=True, capture_output=True).stdout
    check(len(der) == 44, f"openssl public key length for OID 1.3.101.{oid}")
    return der[-32:], prefix + private


def openssl_sign(private_der, message):
    with tempfile.TemporaryDirectory() as folder:
        key = os.path.join(folder, "key.der")
        data = os.path.join(folder, "message")
        open(key, "wb").write(private_der)
        open(data, "wb").write(message)
        return subprocess.run(["openssl", "pkeyutl", "-sign", "-rawin", "-keyform", "DER", "-inkey",
                               key, "-in", data], check=True, capture_output=True).stdout


def check_edwards25519(curve, words, mode):
    name = EDWARDS[curve]
    item = lambda key: words.get((curve, key), 0)
    spec = spec_edwards25519()
    if spec is None:
        return
    p, n, h = item("CurveItemP"), item("CurveItemN"), item("CurveItemCofactor")
    a, d, gx, gy = item("CurveItemA"), item("CurveItemB"), item("CurveItemGx"), item("CurveItemGy")

    # Base parameters against the specification's formulas
    check(p == spec["p"], f"{name} p")
    check(n == spec["n"], f"{name} n")
    check(h == spec["h"], f"{name} h")
    check(a == p - 1, f"{name} a = -1")
    check((d * 121666 + 121665) % p == 0, f"{name} d = -121665 / 121666")
    check(gy * 5 % p == 4, f"{name} Gy = 4 / 5")
    check(gx % 2 == 0 and 0 < gx < p, f"{name} Gx even")
    check(pow(a, (p - 1) // 2, p) == 1, f"{name} a a square")
    check(pow(d, (p - 1) // 2, p) == p - 1, f"{name} d not a square")
    group = Edwards(p, a, d)
    base = (gx, gy)
    check(group.on_curve(base), f"{name} G on curve")
    check(group.mul(n, base) == (0, 1), f"{name} n G is the identity")

    # Mode and header: FIELD 2, the prime layout
    words_p = (p.bit_length() + 63) // 64
    words_n = (n.bit_length() + 63) // 64
    check(mode.get("field_mode") == "FieldPrime", f"{name} field mode")
    check(int(mode.get("edwards", -1)) == 1, f"{name} Edwards bit")
    check(int(mode.get("pentanomial", -1)) == 0 and int(mode.get("m", -1)) == 0, f"{name} no polynomial")
    check(int(mode.get("words_p", -1)) == words_p, f"{name} words of p")
    check(int(mode.get("words_n", -1)) == words_n, f"{name} words of n")
    check(mode.get("header") == (2 | words_p << 8 | words_n << 12), f"{name} table header")

    # Derived constants, r3 holding 2 d R
    r = pow(2, 64 * words_p, p)
    rn = pow(2, 64 * words_n, n)
    check(item("CurveItemOneP") == r, f"{name} R mod p")
    check(item("CurveItemR2P") == r * r % p, f"{name} R^2 mod p")
    check(item("CurveItemAMont") == a * r % p, f"{name} a R")
    check(item("CurveItemBMont") == d * r % p, f"{name} d R")
    check(item("CurveItemB3Mont") == 2 * d * r % p, f"{name} 2 d R")
    check(item("CurveItemGxMont") == gx * r % p, f"{name} Gx R")
    check(item("CurveItemGyMont") == gy * r % p, f"{name} Gy R")
    check(item("CurveItemPInv") * p % 2**64 == 2**64 - 1, f"{name} -p^-1 mod 2^64")
    check(item("CurveItemOneN") == rn, f"{name} R mod n")
    check(item("CurveItemR2N") == rn * rn % n, f"{name} R^2 mod n")
    check(item("CurveItemNInv") * n % 2**64 == 2**64 - 1, f"{name} -n^-1 mod 2^64")

    # OpenSSL's keys and signatures. An Ed25519 public key is the encoding of s G for the clamped
    # s of RFC 8032; an X25519 public key is the Montgomery u = (1 + y) / (1 - y) of s G.
    for seed in range(4):
        private = hashlib.sha256(b"edwards25519 ROM check %d" % seed).digest()

        expanded = hashlib.sha512(private).digest()
        scalar = int.from_bytes(expanded[:32], "little") & ~7 & (2**254 - 1) | 2**254
        public, private_der = openssl_key(0x70, private)
        x, y = group.mul(scalar, base)
        check(int.to_bytes(y | (x & 1) << 255, 32, "little") == public,
              f"{name} Ed25519 public key {seed} from OpenSSL")

        message = b"curve ROM signature %d" % seed
        signature = openssl_sign(private_der, message)
        check(len(signature) == 64, f"{name} Ed25519 signature length {seed}")
        big_r = signature[:32]
        s_value = int.from_bytes(signature[32:], "little")
        k = int.from_bytes(hashlib.sha512(big_r + public + message).digest(), "little") % n
        ry = int.from_bytes(big_r, "little") & (2**255 - 1)
        # S G - k A must give R
        candidate = group.add(group.mul(s_value, base), group.mul(k, ((p - x) % p, y)))
        check(s_value < n and candidate[1] == ry and (candidate[0] & 1) == big_r[31] >> 7,
              f"{name} OpenSSL Ed25519 signature {seed} verifies with the ROM's n and G")

        clamped = int.from_bytes(private, "little") & ~7 & (2**254 - 1) | 2**254
        public_u, _ = openssl_key(0x6e, private)
        _, y = group.mul(clamped, base)
        u = (1 + y) * pow(1 - y, -1, p) % p
        check(int.to_bytes(u, 32, "little") == public_u, f"{name} X25519 public key {seed} from OpenSSL")


def main():
    words, modes = read_rom(sys.argv[1])
    for curve, name in CURVES.items():
        params = ecparam(name)
        item = lambda key: words.get((curve, key), 0)
        mode = modes.get(curve, {})
        binary = params["binary"]
        p, n = params["p"], params["n"]

        # Base parameters
        check(item("CurveItemP") == p, f"{name} p")
        check(item("CurveItemN") == n, f"{name} n")
        check(item("CurveItemA") == params["a"], f"{name} a")
        check(item("CurveItemB") == params["b"], f"{name} b")
        check(item("CurveItemGx") == params["gx"], f"{name} Gx")
        check(item("CurveItemGy") == params["gy"], f"{name} Gy")
        check(item("CurveItemCofactor") == params["h"], f"{name} h")

        # Mode
        if binary:
            terms = [i for i in range(p.bit_length()) if p >> i & 1]
            m = p.bit_length() - 1
            middle = sorted(terms[1:-1])
            words_p = (m + 63) // 64
            k = middle + [0] * (3 - len(middle))
            expect_k = (0, 0, middle[0]) if len(middle) == 1 else tuple(middle)
            check(mode.get("field_mode") == "FieldBinaryFast", f"{name} field mode")
            check(int(mode.get("m", -1)) == m, f"{name} m")
            check((int(mode.get("k1", -1)), int(mode.get("k2", -1)), int(mode.get("k3", -1)))
                  == expect_k, f"{name} middle exponents")
            check(int(mode.get("pentanomial", -1)) == (len(middle) == 3), f"{name} pentanomial")
            del k
        else:
            m = 0
            expect_k = (0, 0, 0)
            words_p = (p.bit_length() + 63) // 64
            check(mode.get("field_mode") == "FieldPrime", f"{name} field mode")
        words_n = (n.bit_length() + 63) // 64
        check(int(mode.get("words_p", -1)) == words_p, f"{name} words of p")
        check(int(mode.get("words_n", -1)) == words_n, f"{name} words of n")
        header = (int(binary) | int(expect_k[0] != 0) << 4 | words_p << 8 | words_n << 12
                  | m << 16 | expect_k[0] << 28 | expect_k[1] << 40 | expect_k[2] << 52)
        check(mode.get("header") == header, f"{name} table header")

        # Derived constants
        rn = pow(2, 64 * words_n, n)
        check(item("CurveItemOneN") == rn, f"{name} R mod n")
        check(item("CurveItemR2N") == rn * rn % n, f"{name} R^2 mod n")
        check(item("CurveItemNInv") * n % 2**64 == 2**64 - 1, f"{name} -n^-1 mod 2^64")
        montgomery = ["CurveItemOneP", "CurveItemR2P", "CurveItemAMont", "CurveItemBMont",
                      "CurveItemB3Mont", "CurveItemGxMont", "CurveItemGyMont", "CurveItemPInv"]
        if binary:
            # The fast path has no Montgomery factor, so the field forms are the plain values
            plain = {"CurveItemOneP": 1, "CurveItemR2P": 1, "CurveItemAMont": params["a"],
                     "CurveItemBMont": params["b"], "CurveItemB3Mont": 0,
                     "CurveItemGxMont": params["gx"], "CurveItemGyMont": params["gy"],
                     "CurveItemPInv": 0}
            for key in montgomery:
                check(item(key) == plain[key], f"{name} {key} on a binary curve")
            check(m - expect_k[2] >= 64 and 3 * (m - expect_k[2]) >= m - 1,
                  f"{name} polynomial on the fast path")
            gx, gy = params["gx"], params["gy"]
            left = gf2_mod(gf2_mul(gy, gy) ^ gf2_mul(gx, gy), p)
            right = gf2_mod(gf2_mul(gf2_mul(gx, gx), gx ^ params["a"]) ^ params["b"], p)
            check(left == right, f"{name} G on curve")
        else:
            r = pow(2, 64 * words_p, p)
            check(item("CurveItemOneP") == r, f"{name} R mod p")
            check(item("CurveItemR2P") == r * r % p, f"{name} R^2 mod p")
            check(item("CurveItemAMont") == params["a"] * r % p, f"{name} a R")
            check(item("CurveItemBMont") == params["b"] * r % p, f"{name} b R")
            check(item("CurveItemB3Mont") == 3 * params["b"] * r % p, f"{name} 3 b R")
            check(item("CurveItemGxMont") == params["gx"] * r % p, f"{name} Gx R")
            check(item("CurveItemGyMont") == params["gy"] * r % p, f"{name} Gy R")
            check(item("CurveItemPInv") * p % 2**64 == 2**64 - 1, f"{name} -p^-1 mod 2^64")
            # The generator lies on the curve
            gx, gy = params["gx"], params["gy"]
            check((gy * gy - gx**3 - params["a"] * gx - params["b"]) % p == 0, f"{name} G on curve")

    for curve in EDWARDS:
        check_edwards25519(curve, words, modes.get(curve, {}))

    # No stray entries
    for curve, key in words:
        check((curve in CURVES or curve in EDWARDS) and key in ITEMS, f"known entry {curve} {key}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

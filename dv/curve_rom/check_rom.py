#!/usr/bin/env python3
"""Check the curve ROM against `openssl ecparam` and recompute its derived constants."""
import re
import subprocess
import sys

CURVES = {
    "CurveP256": "prime256v1",
    "CurveP224": "secp224r1",
    "CurveB233": "sect233r1",
    "CurveB283": "sect283r1",
}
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

    # No stray entries
    for curve, key in words:
        check(curve in CURVES and key in ITEMS, f"known entry {curve} {key}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

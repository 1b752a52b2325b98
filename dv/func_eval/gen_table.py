#!/usr/bin/env python3
# ============================================================================
# gen_table.py : writes the function evaluator constant tables
# ============================================================================
"""Write rtl/mvp_func_eval_table.sv for the function evaluator."""

import argparse
import math
import os
import sys

# ----------------------------------------------------------------------------
# Formats
# ----------------------------------------------------------------------------
ARG_W = 16      # argument fraction bits
RES_FRAC = 16   # result fraction bits
RES_W = 17      # result width, 1.16

# Chosen widths, settled by exhaustive simulation
INDEX_W = {"exp2": 7, "recip": 8}
GUARD_W = {"exp2": 2, "recip": 1}
SLOPE_FRAC = {"exp2": 9, "recip": 8}

FUNCS = ("exp2", "recip")
DEFAULT_OUT = os.path.join(
    os.path.dirname(os.path.abspath(__file__)), "..", "..", "rtl",
    "mvp_func_eval_table.sv")


# ----------------------------------------------------------------------------
# Reference functions
# ----------------------------------------------------------------------------
def func_value(func, arg):
    """Exact-as-double value of the function at a 16-bit argument."""
    if func == "exp2":
        return 2.0 ** (arg / 65536.0)
    return 1.0 / (1.0 + arg / 65536.0)


def func_value_real(func, x_offset):
    """Function of x in [0, 1] (exp2) or 1 + x (recip)."""
    if func == "exp2":
        return 2.0 ** x_offset
    return 1.0 / (1.0 + x_offset)


# ----------------------------------------------------------------------------
# Table construction
# ----------------------------------------------------------------------------
def build_table(func, index_w, guard_w, slope_frac):
    """Return dict with intercepts, slopes, base and widths for one function.

    exp2 interpolates up from the left end of the segment with the low bits.
    recip has a negative slope, so it interpolates down from the right end
    of the segment with the inverted low bits and a positive slope.
    """
    low_w = ARG_W - index_w
    low_max = (1 << low_w) - 1
    segs = 1 << index_w
    h = 1.0 / segs
    slope_scale = 1 << slope_frac
    icpt_scale = 1 << (RES_FRAC + guard_w)

    slopes = []
    centred = []
    for k in range(segs):
        y0 = func_value_real(func, k * h)
        y1 = func_value_real(func, (k + 1) * h)
        secant = abs(y1 - y0) / h
        slope_q = int(math.floor(secant * slope_scale + 0.5))
        slope_v = slope_q / slope_scale
        resid = []
        for low in range(low_max + 1):
            x = (k << low_w) + low
            mult = low if func == "exp2" else low_max - low
            resid.append(func_value(func, x) - slope_v * mult / 65536.0)
        # Intercept centred between the extreme residuals of the segment
        centred.append((max(resid) + min(resid)) / 2.0)
        slopes.append(slope_q)

    base_ulps = int(math.floor(min(centred) * (1 << RES_FRAC)))
    base = base_ulps / (1 << RES_FRAC)
    icpts = [int(math.floor((a - base) * icpt_scale + 0.5)) for a in centred]
    if min(icpts) < 0:
        raise ValueError("negative stored intercept")
    return {
        "func": func,
        "index_w": index_w,
        "low_w": low_w,
        "guard_w": guard_w,
        "slope_frac": slope_frac,
        "base_ulps": base_ulps,
        "icpts": icpts,
        "slopes": slopes,
        "icpt_w": max(icpts).bit_length(),
        "slope_w": max(slopes).bit_length(),
    }


# ----------------------------------------------------------------------------
# Bit-exact datapath model
# ----------------------------------------------------------------------------
def model_result(tab, arg):
    """Result of the datapath in units of 2^-16, as the RTL computes it."""
    low_w = tab["low_w"]
    low_max = (1 << low_w) - 1
    index = arg >> low_w
    low = arg & low_max
    mult = low if tab["func"] == "exp2" else low_max - low
    extra = tab["slope_frac"]
    guard = tab["guard_w"]
    frac = max(extra, guard)
    total = (tab["base_ulps"] << frac) + (1 << (frac - 1))
    total += tab["icpts"][index] << (frac - guard)
    total += (tab["slopes"][index] * mult) << (frac - extra)
    return (total >> frac) & ((1 << RES_W) - 1)


def check_table(tab):
    """Exhaustive faithfulness check, returns (ok, next_nearest, max_err)."""
    next_nearest = 0
    max_err = 0.0
    ok = True
    for arg in range(1 << ARG_W):
        exact = func_value(tab["func"], arg) * 65536.0
        res = model_result(tab, arg)
        lo = math.floor(exact)
        if exact == lo:
            good = res == lo
        else:
            good = res in (lo, lo + 1)
        if not good:
            ok = False
        if res != math.floor(exact + 0.5):
            next_nearest += 1
        max_err = max(max_err, abs(res - exact))
    return ok, next_nearest, max_err


def table_bits(tab):
    return (1 << tab["index_w"]) * (tab["icpt_w"] + tab["slope_w"])


def sweep(funcs):
    """Narrowest passing slope fraction for each segment count and guard."""
    for func in funcs:
        print(f"{func}: N guard slope_frac  bits  next_nearest  max_err_ulp")
        for index_w in (INDEX_W[func] - 1, INDEX_W[func]):
            for guard_w in range(0, 6):
                found = False
                for slope_frac in range(4, 14):
                    tab = build_table(func, index_w, guard_w, slope_frac)
                    ok, nn, err = check_table(tab)
                    if ok:
                        print(f"  {index_w:2d} {guard_w:5d} {slope_frac:10d} "
                              f"{table_bits(tab):6d} {nn:12d} {err:11.4f}")
                        found = True
                        break
                if not found:
                    print(f"  {index_w:2d} {guard_w:5d}       none")


# ----------------------------------------------------------------------------
# SystemVerilog output
# ----------------------------------------------------------------------------
def emit(tabs, script_path):
    frac = max(max(t["guard_w"], t["slope_frac"]) for t in tabs.values())
    slope_frac_max = max(t["slope_frac"] for t in tabs.values())
    icpt_w = RES_FRAC + frac
    slope_w = 1 + slope_frac_max
    sum_w = RES_W + frac

    lines = []
    add = lines.append
    add("// " + "=" * 76)
    add(f"// mvp_func_eval_table.sv : generated by {script_path}, do not edit")
    add("// " + "=" * 76)
    add("")
    add("package mvp_func_eval_table;")
    add("")
    add("  // " + "-" * 74)
    add("  // Widths")
    add("  // " + "-" * 74)
    params = [
        ("Exp2IndexW", tabs["exp2"]["index_w"]),
        ("RecipIndexW", tabs["recip"]["index_w"]),
        ("LowW", ARG_W - min(t["index_w"] for t in tabs.values())),
        ("SumFracW", frac),
        ("SumW", sum_w),
        ("InterceptW", icpt_w),
        ("SlopeW", slope_w),
        ("SlopeShift", frac - slope_frac_max),
    ]
    for name, value in params:
        add(f"  localparam int unsigned {name} = {value};")
    add("")
    add("  typedef logic [InterceptW-1:0] intercept_t;")
    add("  typedef logic [SlopeW-1:0] slope_t;")
    add("  typedef logic [SumW-1:0] sum_t;")
    add("")
    add("  typedef struct packed {")
    add("    intercept_t intercept;")
    add("    slope_t     slope;")
    add("  } entry_t;")
    add("")
    add("  // Intercept offset plus half a result LSB, added in the tree")
    consts = []
    for func, name in (("exp2", "Exp2Constant"), ("recip", "RecipConstant")):
        value = (tabs[func]["base_ulps"] << frac) + (1 << (frac - 1))
        consts.append((name, value))
    for name, value in consts:
        add(f"  localparam sum_t {name} = {sum_w}'h{value:0{(sum_w + 3) // 4}X};")

    for func, fname in (("exp2", "exp2_entry"), ("recip", "recip_entry")):
        tab = tabs[func]
        title = "2^x" if func == "exp2" else "1/x"
        idx_param = "Exp2IndexW" if func == "exp2" else "RecipIndexW"
        icpt_shift = frac - tab["guard_w"]
        slope_shift = slope_frac_max - tab["slope_frac"]
        idx_digits = (tab["index_w"] + 3) // 4
        add("")
        add("  // " + "-" * 74)
        add(f"  // {title}, {tab['icpt_w']}-bit intercepts and {tab['slope_w']}-bit slopes")
        add("  // " + "-" * 74)
        add(f"  function automatic entry_t {fname}(input logic [{idx_param}-1:0] index);")
        add("    entry_t entry;")
        add("    unique case (index)")
        for k in range(1 << tab["index_w"]):
            icpt = tab["icpts"][k] << icpt_shift
            slope = tab["slopes"][k] << slope_shift
            key = f"{tab['index_w']}'h{k:0{idx_digits}X}"
            add(f"      {key + ':':<8} entry = '{{{icpt_w}'h{icpt:0{(icpt_w + 3) // 4}X}, "
                f"{slope_w}'h{slope:0{(slope_w + 3) // 4}X}}};")
        add("      default: entry = '0;")
        add("    endcase")
        add("    return entry;")
        add("  endfunction")
    add("")
    add("endpackage")
    return "\n".join(lines) + "\n"


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--output", default=DEFAULT_OUT)
    parser.add_argument("--sweep", action="store_true")
    for func in FUNCS:
        parser.add_argument(f"--guard-{func}", type=int, default=GUARD_W[func])
        parser.add_argument(f"--slope-frac-{func}", type=int,
                            default=SLOPE_FRAC[func])
    args = parser.parse_args()

    if args.sweep:
        sweep(FUNCS)
        return 0

    tabs = {}
    for func in FUNCS:
        tab = build_table(func, INDEX_W[func],
                          getattr(args, f"guard_{func}"),
                          getattr(args, f"slope_frac_{func}"))
        tabs[func] = tab
        ok, nn, err = check_table(tab)
        print(f"{func}: N={tab['index_w']} guard={tab['guard_w']} "
              f"slope_frac={tab['slope_frac']} intercept_w={tab['icpt_w']} "
              f"slope_w={tab['slope_w']} bits={table_bits(tab)} "
              f"model {'faithful' if ok else 'NOT faithful'} "
              f"next_nearest={nn} max_err={err:.4f} ulp")

    text = emit(tabs, "dv/func_eval/gen_table.py")
    with open(args.output, "w", encoding="ascii") as handle:
        handle.write(text)
    return 0


if __name__ == "__main__":
    sys.exit(main())

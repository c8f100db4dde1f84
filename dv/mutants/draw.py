#!/usr/bin/env python3
# Draws one-line RTL faults from the committed tree into dv/mutants/mutants.tsv
import argparse
import hashlib
import os
import re
import subprocess
import sys

UNITS = ["enc", "gcm", "frg", "sad", "ras", "dec", "csr"]
SEED = "alliston-mutants-1"
COMMIT = "HEAD"

# al_kex units are single files of rtl/kex/, each with the test that runs it
KEX_UNITS = ["kex_apb", "kex_seq", "kex_prog", "kex_mont", "kex_mul64", "kex_arith", "kex_ram",
             "kex"]
KEX_SEED = "alliston-kex-mutants-1"
KEX_TESTS = {
    "kex_apb": "make -C dv/unit/kex_apb test",
    "kex_seq": "make -C dv/unit/kex_seq test",
    "kex_prog": "make -C dv/unit/kex_seq test",
    "kex_mont": "make -C dv/unit/kex_mont test",
    "kex_mul64": "make -C dv/unit/kex_mont test",
    "kex_arith": "make -C dv/unit/kex_arith test",
    "kex_ram": "make -C dv/unit/kex_arith test",
    "kex": "make -f dv/kex/kex.mk kex-test",
}

# al_pcl units are single files of rtl/pcl/ too. Units without a testbench of
# their own run under the top-level tests.
PCL_UNITS = ["pcl_parse", "pcl_issue", "pcl_hash", "pcl_exact", "pcl_trie_level", "pcl_trie",
             "pcl_rule", "pcl_out", "pcl_cmd", "pcl_csr", "pcl"]
PCL_SEED = "alliston-pcl-mutants-1"
PCL_TOP_TEST = "make -f dv/pcl/pcl.mk pcl-test"
PCL_TESTS = {
    "pcl_hash": "make -C dv/unit/pcl_exact test",
    "pcl_exact": "make -C dv/unit/pcl_exact test",
    "pcl_trie_level": "make -C dv/unit/pcl_trie test",
    "pcl_trie": "make -C dv/unit/pcl_trie test",
}
HEADER = ["id", "unit", "file", "line", "class", "old", "new", "test"]

# A name part from this list makes the assigned signal control
CONTROL_WORDS = {
    "state", "st", "valid", "vld", "ready", "rdy", "last", "first", "cnt", "count", "counter",
    "ptr", "wptr", "rptr", "en", "enable", "busy", "req", "ack", "full",
    "empty", "start", "done", "go", "sel", "we", "re", "wr", "rd", "push", "pop", "pend",
    "pending", "stall", "hold", "grant", "idle", "fire", "take", "accept", "issue", "level",
    "credit", "timer", "lock", "flush", "clear", "active", "sop", "eop", "cs", "fill", "used",
    "idx", "index", "slot", "turn", "run", "step", "phase", "mode", "hit", "miss", "match",
    "free", "alloc", "evict", "drop", "stop", "wait", "left", "remain",
}

DECL = re.compile(r"^(input|output|inout|wire|reg|integer|genvar|localparam|parameter|real|time)\b")
SKIP = re.compile(r"^(module|endmodule|function|endfunction|task|endtask|generate|endgenerate|"
                  r"always|initial|for|`|end\b|endcase|begin\b|else\s*begin|else$|default\s*:\s*(begin)?$)")
INSTANCE = re.compile(r"^[A-Za-z_]\w*\s+(#\s*\(|[A-Za-z_]\w*\s*\()")
LABEL = re.compile(r"^((?:[A-Za-z_]\w*|\d+'[bdh][0-9a-fA-F_xz]+|\d+)(?:\s*,\s*(?:[A-Za-z_]\w*|\d+'[bdh][0-9a-fA-F_xz]+|\d+))*"
                   r"|default)\s*:\s*(?!:)")
ASSIGN = re.compile(r"^(assign\s+)?([A-Za-z_][\w.]*|\{[^}]*\})\s*(\[[^=]*\])?\s*(<=|=)(?!=)")
TOKEN = re.compile(r"\s+|\d*'[sS]?[bBoOdDhH][0-9a-fA-F_xzXZ?]+|\d+|[A-Za-z_$][\w$]*|"
                   r"<<<|>>>|===|!==|==|!=|<=|>=|&&|\|\||<<|>>|~&|~\||~\^|\^~|\+:|-:|.")


def block_of(unit):
    return "kex" if unit in KEX_UNITS else "pcl" if unit in PCL_UNITS else "ipsec"


def git_show(path):
    return subprocess.run(["git", "show", f"{COMMIT}:{path}"], check=True, capture_output=True,
                          text=True).stdout


def strip_comments(lines):
    out, block = [], False
    for text in lines:
        code, i = "", 0
        while i < len(text):
            if block:
                j = text.find("*/", i)
                if j < 0:
                    i = len(text)
                else:
                    block, i = False, j + 2
            elif text.startswith("/*", i):
                block, i = True, i + 2
            elif text.startswith("//", i):
                break
            else:
                code += text[i]
                i += 1
        out.append(code)
    return out


def widths(code_lines):
    one_bit = set()
    for code in code_lines:
        m = re.match(r"^\s*(input|output|inout)?\s*(wire|reg)?\s*([A-Za-z_]\w*(\s*,\s*[A-Za-z_]\w*)*)\s*;", code)
        if m and (m.group(1) or m.group(2)):
            for name in m.group(3).split(","):
                one_bit.add(name.strip())
    return one_bit


def classify(lhs, one_bit):
    base = re.sub(r"[\[{].*", "", lhs).strip()
    parts = base.lower().split("_")
    if any(p in CONTROL_WORDS for p in parts[1:] + [re.sub(r"\d+$", "", p) for p in parts[1:]]):
        return "control"
    if base in one_bit:
        return "control"
    return "data"


def candidates(path):
    raw = git_show(path).split("\n")
    code = strip_comments(raw)
    one_bit = widths(code)
    rows = []
    in_ports = in_inst = False
    reset_depth = None
    depth = 0
    cont = None  # kind, class and open parentheses of an unterminated statement
    for number, (text, line) in enumerate(zip(raw, code), start=1):
        s = line.strip()
        t = text.strip()
        depth -= len(re.findall(r"\bend\b", s)) + len(re.findall(r"\bendcase\b", s))
        if reset_depth is not None and depth < reset_depth:
            reset_depth = None
        depth += len(re.findall(r"\bbegin\b", s)) + len(re.findall(r"\bcasez?\b", s))
        if re.match(r"^if\s*\(\s*!\s*rst_n\s*\)", s):
            reset_depth = depth
            continue
        if not s:
            continue
        if s.startswith("module"):
            in_ports = True
        if in_ports:
            in_ports = not s.endswith(");")
            continue
        if in_inst:
            in_inst = not s.endswith(");")
            continue
        if reset_depth is not None or "\t" in text:
            cont = None
            continue
        if cont is not None:
            kind, cls, level = cont
            rows.append((number, cls, t, 0, kind))
            level += s.count("(") - s.count(")")
            cont = None if (s.endswith(";") if kind == "stmt" else level <= 0) else (kind, cls, level)
            continue
        if DECL.match(s):
            continue
        body = s
        label = LABEL.match(body)
        if label:
            body = body[label.end():].strip()
        body = re.sub(r"^(end\s+)?(else\s*)?", "", body)
        if not body or re.match(r"^(begin|end|endcase|endfunction|endmodule|endgenerate)\b", body):
            continue
        if SKIP.match(body):
            continue
        if INSTANCE.match(body) and not re.match(r"^(assign|if|case|casez)\b", body):
            in_inst = not s.endswith(");")
            continue
        offset = t.find(body)
        if offset < 0:
            continue
        if re.match(r"^(if|case|casez)\s*\(", body):
            level = body.count("(") - body.count(")")
            rows.append((number, "control", t, offset, "cond"))
            if matching_paren(body, body.index("(")) is None:
                cont = ("cond", "control", level)
            continue
        m = ASSIGN.match(body)
        if m:
            cls = classify(m.group(2), one_bit)
            rows.append((number, cls, t, offset + m.end(), "stmt"))
            if not s.endswith(";"):
                cont = ("stmt", cls, 0)
    return rows


def matching_paren(text, start):
    level = 0
    for i in range(start, len(text)):
        if text[i] == "(":
            level += 1
        elif text[i] == ")":
            level -= 1
            if level == 0:
                return i
    return None


def tokens(text):
    return [(m.start(), m.group()) for m in TOKEN.finditer(text)]


def is_const(tok):
    return re.fullmatch(r"[A-Z][A-Z0-9_]*|\d+|\d*'[sS]?[bBoOdDhH][0-9a-fA-F_xzXZ?]+", tok) is not None


def operand_end(toks, i):
    # Index past one primary starting at token i
    while i < len(toks) and toks[i][1].isspace():
        i += 1
    if i >= len(toks):
        return None
    tok = toks[i][1]
    if tok in ("~", "!"):
        return operand_end(toks, i + 1)
    if tok in ("(", "{"):
        close = {"(": ")", "{": "}"}[tok]
        level = 0
        for j in range(i, len(toks)):
            if toks[j][1] == tok:
                level += 1
            elif toks[j][1] == close:
                level -= 1
                if level == 0:
                    return j + 1
        return None
    if re.fullmatch(r"[A-Za-z_]\w*", tok) or is_const(tok):
        j = i + 1
        while j < len(toks) and toks[j][1] in ("[", "("):
            close = {"[": "]", "(": ")"}[toks[j][1]]
            level = 0
            for k in range(j, len(toks)):
                if toks[k][1] == toks[j][1]:
                    level += 1
                elif toks[k][1] == close:
                    level -= 1
                    if level == 0:
                        break
            j = k + 1
        return j
    return None


def mutate(text, start, kind, one_bit):
    # First operator of the fixed list that applies, at its first place in the expression
    expr_end = len(text)
    if kind == "cond" and start > 0:
        open_at = text.index("(", start)
        close = matching_paren(text, open_at)
        start, expr_end = open_at, (close + 1 if close is not None else len(text))
    comment = text.find("//", start)
    if comment >= 0:
        expr_end = min(expr_end, comment)
    toks = [(p + start, t) for p, t in tokens(text[start:expr_end])]
    bracket = 0
    plain = []  # tokens outside index brackets, with their neighbours
    for idx, (pos, tok) in enumerate(toks):
        if tok == "[":
            bracket += 1
        elif tok == "]":
            bracket -= 1
        elif bracket == 0 and not tok.isspace():
            plain.append(idx)
    words = [i for i in plain]

    def prev_tok(i):
        j = i - 1
        while j >= 0 and toks[j][1].isspace():
            j -= 1
        return toks[j][1] if j >= 0 else None

    def next_tok(i):
        j = i + 1
        while j < len(toks) and toks[j][1].isspace():
            j += 1
        return toks[j][1] if j < len(toks) else None

    def binary(i):
        p = prev_tok(i)
        return p is not None and (re.fullmatch(r"[\w$']+", p) is not None or p in (")", "]", "}"))

    def swap(i, new):
        pos, tok = toks[i]
        return text[:pos] + new + text[pos + len(tok):]

    simple = [("==", "!=", "== to !="), ("!=", "==", "!= to =="), ("&&", "||", "&& to ||"),
              ("||", "&&", "|| to &&"), ("<", "<=", "< to <="), ("<=", "<", "<= to <"),
              (">", ">=", "> to >="), (">=", ">", ">= to >")]
    for old, new, name in simple:
        for i in words:
            if toks[i][1] == old:
                return swap(i, new), name
    for old, new, name in (("+", "-", "+ to -"), ("-", "+", "- to +")):
        for i in words:
            if toks[i][1] == old and binary(i):
                p, n = prev_tok(i), next_tok(i)
                if p is not None and n is not None and is_const(p) and is_const(n):
                    continue
                return swap(i, new), name
    for i in words:
        if toks[i][1] in ("1'b1", "1'b0"):
            return swap(i, "1'b0" if toks[i][1] == "1'b1" else "1'b1"), "1'b1 and 1'b0 swapped"
    for i in words:
        if toks[i][1] == "~":
            return swap(i, ""), "~x to x"
    for i in words:
        if toks[i][1] == "!" and next_tok(i) in one_bit:
            return swap(i, ""), "!x to x"
    for i in words:
        if toks[i][1] in ("&", "|") and binary(i):
            end = operand_end(toks, i + 1)
            if end is None:
                continue
            left = toks[i][0]
            while left > 0 and text[left - 1] == " ":
                left -= 1
            right = toks[end][0] if end < len(toks) else expr_end
            if toks[i][1] == "&":
                name = "AND term dropped"
            else:
                name = "OR term dropped"
            return text[:left] + text[right:], name
    return None, None


def seed_file(path, phrase, size=1 << 20):
    block, out, counter = phrase.encode(), bytearray(), 0
    while len(out) < size:
        out += hashlib.sha256(block + counter.to_bytes(8, "big")).digest()
        counter += 1
    with open(path, "wb") as handle:
        handle.write(out[:size])


def shares(counts, total, units):
    whole = sum(counts.values())
    quota = {u: total * c // whole for u, c in counts.items()}
    rest = sorted(counts, key=lambda u: (-(total * counts[u] % whole), units.index(u)))
    for u in rest[:total - sum(quota.values())]:
        quota[u] += 1
    return quota


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--table", default="dv/mutants/mutants.tsv")
    ap.add_argument("--add", type=int, default=0, help="rows to add to an existing table")
    ap.add_argument("--count", type=int, default=30)
    ap.add_argument("--work", default="build/mutants")
    ap.add_argument("--commit", default="HEAD", help="tree to draw from")
    block_arg = ap.add_mutually_exclusive_group()
    block_arg.add_argument("--kex", action="store_true", help="draw from the al_kex units")
    block_arg.add_argument("--pcl", action="store_true", help="draw from the al_pcl units")
    args = ap.parse_args()
    global COMMIT
    COMMIT = args.commit

    existing = []
    if os.path.exists(args.table):
        if not args.add:
            sys.exit(f"{args.table} exists: later draws only add rows (--add N)")
        with open(args.table) as handle:
            existing = [line.rstrip("\n").split("\t") for line in handle][1:]
    total = args.add or args.count
    # Each block keeps its own phrase, so a later draw of one block leaves the others alone
    block = "kex" if args.kex else "pcl" if args.pcl else "ipsec"
    units, base = {"kex": (KEX_UNITS, KEX_SEED), "pcl": (PCL_UNITS, PCL_SEED),
                   "ipsec": (UNITS, SEED)}[block]
    earlier = [r for r in existing if block_of(r[1]) == block]
    phrase = base if not earlier else f"{base}+{len(earlier)}"

    pool, one_bits = [], {}
    for unit in units:
        if args.kex:
            files = [f"rtl/kex/al_{unit}.v"]
        elif args.pcl:
            files = [f"rtl/pcl/al_{unit}.v"]
        else:
            files = subprocess.run(["git", "ls-tree", "--name-only", COMMIT, f"rtl/{unit}/"],
                                   check=True, capture_output=True, text=True).stdout.split()
        for path in sorted(f for f in files if f.endswith(".v")):
            one_bits[path] = widths(strip_comments(git_show(path).split("\n")))
            for number, cls, text, start, kind in candidates(path):
                pool.append((unit, path, number, cls, text, start, kind))

    counts = {c: {u: sum(1 for p in pool if p[0] == u and p[3] == c) for u in units}
              for c in ("control", "data")}
    quota = {"control": shares(counts["control"], total // 2, units),
             "data": shares(counts["data"], total - total // 2, units)}
    for c in quota:
        print(f"{c:8s} lines " + " ".join(f"{u}={counts[c][u]}" for u in units), file=sys.stderr)
        print(f"{c:8s} share " + " ".join(f"{u}={quota[c][u]}" for u in units), file=sys.stderr)

    os.makedirs(args.work, exist_ok=True)
    source = os.path.join(args.work, "random.bin")
    seed_file(source, phrase)
    listing = "".join(f"{i}\n" for i in range(len(pool)))
    order = subprocess.run(["shuf", f"--random-source={source}"], input=listing, check=True,
                           capture_output=True, text=True).stdout.split()

    taken = {(r[2], r[5]) for r in existing}
    rows = []
    for index in map(int, order):
        unit, path, number, cls, text, start, kind = pool[index]
        if quota[cls][unit] == 0 or (path, text) in taken:
            continue
        new, _ = mutate(text, start, kind, one_bits[path])
        if new is None or new.strip() == text:
            continue
        quota[cls][unit] -= 1
        taken.add((path, text))
        if args.kex:
            test = KEX_TESTS[unit]
        elif args.pcl:
            test = PCL_TESTS.get(unit, PCL_TOP_TEST)
        else:
            test = f"make -C dv/unit/{unit} test"
        rows.append([unit, path, str(number), cls, text, new.strip(), test])
        if len(rows) == total:
            break

    rows.sort(key=lambda r: (units.index(r[0]), r[1], int(r[2])))
    # Numbers continue after the highest row ever drawn, so a removed row's id is never reused
    first = max((int(r[0][1:]) for r in existing), default=0) + 1
    with open(args.table, "a" if existing else "w") as handle:
        if not existing:
            handle.write("\t".join(HEADER) + "\n")
        for n, row in enumerate(rows, start=first):
            handle.write("\t".join([f"m{n:02d}"] + row) + "\n")
    print(f"{len(rows)} rows written to {args.table}", file=sys.stderr)


if __name__ == "__main__":
    main()

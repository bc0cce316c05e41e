#!/usr/bin/env python3
# =============================================================================
# mutants.py : draw, apply and run one-line RTL mutants
# =============================================================================

import argparse
import hashlib
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
MUTANT_DIR = ROOT / "dv" / "mutants"
TABLE = MUTANT_DIR / "table.tsv"
README = MUTANT_DIR / "README.rst"

COLUMNS = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "tests", "status"]
TABLE_NOTE = [
    "# Deliberate test bugs: one-line RTL faults that the unit tests must catch.",
    "# Each row is applied only to a copy of the tree by scripts/mutants.py, never to rtl/.",
    "# Rows are drawn once, later draws only add rows, and the status column holds the results.",
]

PER_KIND = 15
SEED_TEXT = "Gauley-TOE mutant draw {round}"
SEED_BYTES = 16384
WAIVER_LIMIT = 2

# ---- Units and their tests ---------------------------------------------------

# File prefix to unit. Checkers, the shared package and the top level are not
# drawn from.
UNIT_PREFIX = [
    ("gy_crc_pkg", "mac"),
    ("gy_mac", "mac"),
    ("gy_rxparse", "rxparse"),
    ("gy_rxcam", "rxparse"),
    ("gy_time", "time"),
    ("gy_tcprx", "tcprx"),
    ("gy_frame", "frame"),
    ("gy_session", "session"),
    ("gy_txsched", "txsched"),
    ("gy_txspec", "txspec"),
    ("gy_rtx", "rtx"),
    ("gy_ordtab", "ordtab"),
    ("gy_csr", "csr"),
    ("gy_ram_1p", "ram"),
    ("gy_ram_1r1w", "ram"),
    ("gy_rst_sync", "ram"),
    ("gy_fifo", "ram"),
]
EXCLUDED_FILES = {"gy_pkg.sv", "gy_toe.sv"}


def _sized(prefix, sizes, names):
    return [f"{prefix}-{size}-{name}" for size in sizes for name in names]


TX_TESTS = ["tx_order_idle", "tx_order_idle_ack", "tx_order_busy", "tx_late_deadline",
            "tx_go_deadline_lane0", "tx_go_deadline_lane4", "tx_refuse_release",
            "tx_send_limit_go", "tx_exempt", "tx_checksums", "tx_throttle", "tx_rtx",
            "tx_arm_checks", "tx_host", "tx_append_timing"]

# Make targets that test each unit, as named by the test fragments
UNIT_TESTS = {
    "mac": ["mac_rx_random", "mac_rx_errors", "mac_rx_min_ipg", "mac_rx_ready",
            "mac_tx_random", "mac_tx_kill", "mac_tx_dic"],
    "rxparse": ["rxparse_frames", "rxparse_frames_seed2"],
    "time": ["time_stamps", "time_bases"],
    "ram": ["ram_1p_flop", "ram_1p_macro", "ram_1r1w_flop", "ram_1r1w_macro",
            "fifo_plain_flop", "fifo_plain_ram", "fifo_commit_flop", "fifo_commit_ram",
            "rst_sync"],
    "tcprx": ["tcprx_synack", "tcprx_in_order", "tcprx_delayed_ack", "tcprx_full_size",
              "tcprx_overlap_trim", "tcprx_duplicate", "tcprx_out_of_window", "tcprx_kill",
              "tcprx_wraparound", "tcprx_fin", "tcprx_reset"],
    "frame": ["frame_smoke_whole", "frame_smoke_three_ends", "frame_smoke_split_length",
              "frame_smoke_session_records", "frame_smoke_bulletin", "frame_smoke_kill",
              "frame_smoke_random", "frame_smoke_error_kill", "frame_smoke_error_commit",
              "frame_smoke_unknown_type", "frame_smoke_fifo_full", "frame_smoke_large"],
    "session": _sized("session", ["large", "small"],
                      ["session_open", "session_ack_window", "session_dupack", "session_rto",
                       "session_rto_recovery", "session_rtt", "session_heartbeat",
                       "session_close", "session_passive_close", "session_reset",
                       "session_b2b", "session_wrap", "session_venue_errors"]),
    "txsched": TX_TESTS,
    "txspec": TX_TESTS,
    "rtx": _sized("rtx", ["large", "small"],
                  ["rtx_append_merge", "rtx_ring_wrap", "rtx_free", "rtx_resegment",
                   "rtx_stale", "rtx_abort", "rtx_append_race", "rtx_random", "rtx_rate",
                   "rtx_burst"]),
    "ordtab": _sized("ordtab", ["large", "small"],
                     ["ordtab_new", "ordtab_dup", "ordtab_unknown", "ordtab_full_set",
                      "ordtab_replace", "ordtab_cancel", "ordtab_fill", "ordtab_overfill",
                      "ordtab_sweep", "ordtab_rate", "ordtab_random"]),
    "csr": [f"csr_{case}_{build}" for build in ["large", "small"]
            for case in ["regs", "shadow", "pulses", "counters", "host_rx", "host_tx", "reset"]],
}


def unit_of(name):
    for prefix, unit in UNIT_PREFIX:
        if name.startswith(prefix):
            return unit
    return None


def unit_tests(unit):
    tests = UNIT_TESTS.get(unit)
    return " ".join(tests) if tests else "pending"


# ---- Tokens ------------------------------------------------------------------

TOKEN_RE = re.compile(r"""
    (?P<ws>\s+)
  | (?P<str>"(?:\\.|[^"\\])*")
  | (?P<num>(?:\d[\d_]*)?'[sS]?[bBoOdDhH][0-9a-fA-FxXzZ?_]+|'[01xXzZ]|\d[\d_]*(?:\.\d+)?)
  | (?P<id>[A-Za-z_$`][\w$]*)
  | (?P<op><<<|>>>|===|!==|<->|->|\+:|-:|::|<=|>=|==|!=|&&|\|\||<<|>>|\*\*|\+\+|--
            |\+=|-=|\|=|&=|\^=|~&|~\||~\^|\^~|[-+*/%<>=!~&|^?:;,.(){}\[\]\#@'])
""", re.X)

OPEN = {"(": ")", "[": "]", "{": "}"}
CLOSE = {")", "]", "}"}


class Tok:
    __slots__ = ("kind", "text", "start", "end")

    def __init__(self, kind, text, start, end):
        self.kind = kind
        self.text = text
        self.start = start
        self.end = end

    def __repr__(self):
        return self.text


def tokenize(code):
    toks = []
    pos = 0
    while pos < len(code):
        match = TOKEN_RE.match(code, pos)
        if not match:
            toks.append(Tok("other", code[pos], pos, pos + 1))
            pos += 1
            continue
        kind = match.lastgroup
        if kind != "ws":
            toks.append(Tok(kind, match.group(), match.start(), match.end()))
        pos = match.end()
    return toks


def split_comment(text, in_block):
    """Return (code, comment, in_block) with // and /* */ comments removed."""
    code = []
    i = 0
    while i < len(text):
        if in_block:
            end = text.find("*/", i)
            if end < 0:
                return "".join(code), "", True
            i = end + 2
            in_block = False
            continue
        if text[i] == '"':
            end = i + 1
            while end < len(text) and text[end] != '"':
                end += 2 if text[end] == "\\" else 1
            code.append(text[i:end + 1])
            i = end + 1
            continue
        if text.startswith("//", i):
            return "".join(code), text[i:], False
        if text.startswith("/*", i):
            in_block = True
            i += 2
            continue
        code.append(text[i])
        i += 1
    return "".join(code), "", in_block


def depth_delta(toks):
    delta = 0
    for tok in toks:
        if tok.text in OPEN:
            delta += 1
        elif tok.text in CLOSE:
            delta -= 1
    return delta


def match_close(toks, index):
    """Index of the bracket closing toks[index], or None on this line."""
    depth = 0
    for j in range(index, len(toks)):
        if toks[j].text in OPEN:
            depth += 1
        elif toks[j].text in CLOSE:
            depth -= 1
            if depth == 0:
                return j
    return None


def excluded_ranges(toks):
    """Token indices that no operator touches: selects, indices and system calls."""
    excluded = set()
    for i, tok in enumerate(toks):
        close = None
        if tok.text == "[":
            close = match_close(toks, i)
        elif tok.kind == "id" and tok.text.startswith("$") and i + 1 < len(toks) \
                and toks[i + 1].text == "(":
            close = match_close(toks, i + 1)
        elif tok.text == "(":
            close = match_close(toks, i)
            # Width of a cast such as (W + 1)'(x)
            if close is None or close + 1 >= len(toks) or toks[close + 1].text != "'":
                close = None
        if close is not None:
            excluded.update(range(i, close + 1))
        elif tok.text == "[":
            excluded.update(range(i, len(toks)))
    return excluded


def operand_end(tok):
    return tok is not None and (tok.kind in ("id", "num", "str") or tok.text in CLOSE)


# ---- Line analysis -------------------------------------------------------------

SKIP_HEADS = {
    "logic", "wire", "reg", "bit", "byte", "int", "integer", "longint", "shortint", "genvar",
    "input", "output", "inout", "localparam", "parameter", "typedef", "import", "package",
    "endpackage", "module", "endmodule", "function", "endfunction", "task", "endtask",
    "always_ff", "always_comb", "always_latch", "always", "initial", "final", "generate",
    "endgenerate", "endcase", "for", "foreach", "while", "repeat", "forever", "assert",
    "assume", "cover", "property", "endproperty", "sequence", "endsequence", "struct", "enum",
    "union", "automatic", "static", "const", "var", "bind", "checker", "endchecker",
}
CASE_WORDS = {"case", "casez", "casex"}
LEAD_WORDS = {"end", "else", "begin", "unique", "unique0", "priority"}
ASSIGN_OPS = {"=", "<=", "+=", "-=", "|=", "&=", "^="}

CONTROL_WORDS = {
    "state", "fsm", "valid", "vld", "ready", "rdy", "en", "enable", "busy", "grant", "req",
    "push", "pop", "start", "stop", "done", "stall", "hold", "kill", "commit", "rollback",
    "mark", "full", "empty", "we", "re", "go", "abort", "pend", "pending", "active", "armed",
    "idle", "sof", "eof", "emit", "fire", "fetch", "drop", "discard", "refuse", "accept",
    "flush",
}
STUCK_WORDS = CONTROL_WORDS - {"state", "fsm"}


DATA_WORDS = {
    "data", "ptr", "addr", "index", "idx", "count", "cnt", "len", "length", "value", "sum",
    "seq", "num", "id", "word", "bytes", "byte", "time", "stamp", "base", "offset", "slot",
    "session", "port", "entry", "payload", "rdata", "wdata", "lane", "mask",
}
SUFFIX_RE = re.compile(r"^(q|d|n|r|s\d+|c\d+|next|reg)$")


def lhs_words(lhs):
    """Control words of a target name, none when it names data (pop_data)."""
    words = []
    for part in re.split(r"[^A-Za-z0-9_]+", strip_index(lhs)):
        words.extend(w.lower() for w in part.split("_") if w)
    significant = [w for w in words if not SUFFIX_RE.match(w)]
    if not significant or significant[-1] in DATA_WORDS:
        return set()
    return set(significant)


def strip_index(text):
    while True:
        stripped = re.sub(r"\[[^\[\]]*\]", "", text)
        if stripped == text:
            return text
        text = stripped


def lhs_path(lhs):
    return re.sub(r"\s+", "", strip_index(lhs))


class Line:
    """One source line with the role it plays in its statement."""

    def __init__(self, number, text):
        self.number = number
        self.text = text
        self.code = ""
        self.comment = ""
        self.toks = []
        self.role = None        # assign, cond or None
        self.head = False       # statement starts on this line
        self.lhs = ""
        self.assign_index = None
        self.complete = False   # whole statement on this line
        self.reset_cond = False
        self.in_reset = False
        self.skip = False
        self.prev_tok = None    # last code token of the line before
        self.kw = ""            # first word of the statement
        self.func = ""          # enclosing function


def find_assign(toks, start):
    """Index of the assignment operator of a statement starting at start."""
    depth = 0
    index_depth = 0
    for i in range(start, len(toks)):
        text = toks[i].text
        if text == "[":
            index_depth += 1
        elif text == "]":
            index_depth -= 1
        if text in OPEN:
            depth += 1
        elif text in CLOSE:
            depth -= 1
        elif depth == 0 and text in ASSIGN_OPS:
            return i if i > start else None
        elif depth == 0 and text in ("?", ";"):
            return None
        if index_depth == 0 and text not in ("[", "]", "{", "}", ".", ",", "::") \
                and toks[i].kind not in ("id", "num"):
            return None
    return None


def case_label_end(toks, start):
    """Index of the colon ending a case item label, or None."""
    depth = 0
    for i in range(start, len(toks)):
        text = toks[i].text
        if text in OPEN:
            depth += 1
        elif text in CLOSE:
            depth -= 1
        elif depth == 0 and text in ASSIGN_OPS | {"?", ";"}:
            return None
        elif depth == 0 and text == ":":
            return i if i > start else None
    return None


def analyse(path):
    raw = path.read_text().split("\n")
    lines = [Line(n + 1, text) for n, text in enumerate(raw)]
    in_block = False
    for line in lines:
        line.code, line.comment, in_block = split_comment(line.text, in_block)
        line.toks = tokenize(line.code)

    state = {"open": None, "depth": 0, "func": "", "case": 0, "begin": 0, "reset": None,
             "synth_off": 0, "in_func": False}
    prev_tok = None
    for line in lines:
        toks = line.toks
        line.prev_tok = prev_tok
        if toks:
            prev_tok = toks[-1]
        if not toks:
            continue

        # Simulation-only regions
        if toks[0].text in ("`ifndef", "`ifdef") and len(toks) > 1 \
                and toks[1].text == "SYNTHESIS":
            state["synth_off"] += 1
        if state["synth_off"]:
            line.skip = True
            if toks[0].text == "`endif":
                state["synth_off"] -= 1
            continue
        if any(t.kind == "id" and t.text.startswith("$") and t.text not in
               ("$clog2", "$bits", "$signed", "$unsigned", "$countones", "$onehot",
                "$onehot0", "$high", "$low", "$size") for t in toks):
            line.skip = True
        if any(t.text in ("assert", "assume", "cover", "initial", "final") for t in toks):
            line.skip = True

        line.in_reset = state["reset"] is not None and state["begin"] > state["reset"]
        classify(line, state)
        if toks[0].text == "function" or state["in_func"]:
            state["in_func"] = toks[-1].text != "endfunction" and toks[0].text != "endfunction"
        line.func = state["func"] if (state["in_func"] or toks[0].text in
                                      ("function", "endfunction")) else ""

        # begin and end depth for reset blocks, case depth
        for tok in toks:
            if tok.text == "begin":
                state["begin"] += 1
            elif tok.text == "end":
                state["begin"] -= 1
                if state["reset"] is not None and state["begin"] <= state["reset"]:
                    state["reset"] = None
            elif tok.text in CASE_WORDS:
                state["case"] += 1
            elif tok.text == "endcase":
                state["case"] -= 1
            elif tok.text == "function" and len(toks) > 2:
                names = [t.text for t in toks if t.kind == "id"]
                for j, t in enumerate(toks):
                    if t.text == "(" and j > 0:
                        state["func"] = toks[j - 1].text
                        break
                else:
                    state["func"] = names[-1] if names else ""
        if line.reset_cond and toks[-1].text == "begin":
            state["reset"] = state["begin"] - 1
    return lines


def classify(line, state):
    toks = line.toks
    open_stmt = state["open"]

    # Port connections inside an instance
    if len(toks) >= 3 and toks[0].text == "." and toks[1].kind == "id" and toks[2].text == "(":
        close = match_close(toks, 2)
        line.head = True
        if toks[1].text[0].isupper():
            line.skip = True
        line.role = "assign"
        line.lhs = toks[1].text
        line.complete = close is not None
        line.assign_index = None
        if open_stmt is not None:
            state["depth"] += depth_delta(toks)
        return

    if open_stmt is not None:
        # Continuation of a statement from an earlier line
        line.kw = open_stmt["kw"]
        line.role = open_stmt["role"]
        line.lhs = open_stmt["lhs"]
        line.skip = line.skip or open_stmt["skip"]
        line.reset_cond = False
        state["depth"] += depth_delta(toks)
        if open_stmt["role"] == "cond":
            if state["depth"] <= 0:
                state["open"] = None
                state["depth"] = 0
        elif state["depth"] <= 0 and ends_statement(toks):
            state["open"] = None
            state["depth"] = 0
        return

    # Leading end, else and begin words
    start = 0
    while start < len(toks) and toks[start].text in LEAD_WORDS:
        start += 1
    if start < len(toks) and toks[start].text == ":" and start > 0 \
            and toks[start - 1].text == "begin":
        start += 2
    if start >= len(toks):
        return
    first = toks[start].text
    line.kw = first

    # Case item labels
    if state["case"] > 0 and first not in SKIP_HEADS and first != "if" \
            and first not in CASE_WORDS:
        colon = case_label_end(toks, start)
        if colon is not None:
            start = colon + 1
            while start < len(toks) and toks[start].text in LEAD_WORDS:
                start += 1
            if start >= len(toks):
                return
            first = toks[start].text
            line.kw = first

    if first in SKIP_HEADS:
        line.skip = True
        stmt = {"kw": first, "role": None, "lhs": "", "skip": True}
    elif first == "if" or first in CASE_WORDS:
        line.role = "cond"
        line.head = True
        cond_open = start + 1
        if cond_open < len(toks) and toks[cond_open].text == "(":
            close = match_close(toks, cond_open)
            cond_toks = toks[cond_open:] if close is None else toks[cond_open:close + 1]
            cond = " ".join(t.text for t in cond_toks)
            if re.search(r"\(\s*[!~]\s*\w*rst\w*\s*\)", cond) or "rst_n" in cond:
                line.reset_cond = True
                line.skip = True
            if close is None:
                stmt = {"kw": first, "role": "cond", "lhs": "", "skip": line.skip}
                state["open"] = stmt
                state["depth"] = depth_delta(toks)
                return
        # Generate conditions on parameters
        if len(toks) >= 3 and toks[-3].text == "begin" and toks[-2].text == ":" \
                and toks[-1].text.startswith("g_"):
            line.skip = True
        line.complete = True
        return
    elif first == "assign":
        index = find_assign(toks, start + 1)
        line.role = "assign"
        line.head = True
        if index is not None:
            line.assign_index = index
            line.lhs = " ".join(t.text for t in toks[start + 1:index])
        stmt = {"kw": first, "role": "assign", "lhs": line.lhs, "skip": False}
    elif first == "return":
        line.role = "assign"
        line.head = True
        line.lhs = state["func"]
        stmt = {"kw": first, "role": "assign", "lhs": line.lhs, "skip": False}
    else:
        index = find_assign(toks, start)
        if index is None:
            stmt = {"kw": first, "role": None, "lhs": "", "skip": True}
            line.skip = True
        else:
            line.role = "assign"
            line.head = True
            line.assign_index = index
            line.lhs = " ".join(t.text for t in toks[start:index])
            stmt = {"kw": first, "role": "assign", "lhs": line.lhs, "skip": False}

    if line.lhs.startswith("unused"):
        line.skip = True
        stmt["skip"] = True

    depth = depth_delta(toks)
    if depth <= 0 and ends_statement(toks):
        line.complete = line.role is not None
        return
    state["open"] = stmt
    state["depth"] = max(depth, 0)


def ends_statement(toks):
    if not toks:
        return False
    last = toks[-1].text
    if last in (";", "begin", "end", "endcase", "endmodule", "endfunction", "else"):
        return True
    if len(toks) >= 3 and toks[-3].text == "begin" and toks[-2].text == ":":
        return True
    return False


# ---- Operators -------------------------------------------------------------------

ONE_RE = re.compile(r"^(?:(\d*)'([sS]?[bBdDhHoO])0*1|1)$")


def replace_tok(code, tok, text):
    return code[:tok.start] + text + code[tok.end:]


def usable(line, excluded, i):
    return i not in excluded and i != line.assign_index


def op_invert_cond(line, excluded):
    if line.role != "cond" or not line.head:
        return None
    toks = line.toks
    for i, tok in enumerate(toks):
        if tok.text == "if" and i + 1 < len(toks) and toks[i + 1].text == "(":
            close = match_close(toks, i + 1)
            if close is None:
                return None
            inner_start = toks[i + 1].end
            inner_end = toks[close].start
            code = line.code
            return code[:inner_start] + "!(" + code[inner_start:inner_end] + ")" \
                + code[inner_end:]
    return None


def op_swap_logic(line, excluded):
    for i, tok in enumerate(line.toks):
        if usable(line, excluded, i) and tok.text in ("&&", "||"):
            return replace_tok(line.code, tok, "||" if tok.text == "&&" else "&&")
    return None


def op_eq_ne(line, excluded):
    for i, tok in enumerate(line.toks):
        if usable(line, excluded, i) and tok.text in ("==", "!="):
            return replace_tok(line.code, tok, "!=" if tok.text == "==" else "==")
    return None


def op_lt_le(line, excluded):
    swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}
    for i, tok in enumerate(line.toks):
        if usable(line, excluded, i) and tok.text in swap:
            return replace_tok(line.code, tok, swap[tok.text])
    return None


def op_one_zero(line, excluded):
    toks = line.toks
    for i, tok in enumerate(toks):
        if not usable(line, excluded, i) or tok.text not in ("+", "-"):
            continue
        prev = toks[i - 1] if i > 0 else line.prev_tok
        if not operand_end(prev) or i + 1 >= len(toks):
            continue
        nxt = toks[i + 1]
        match = ONE_RE.match(nxt.text) if nxt.kind == "num" else None
        if match and not (i + 2 < len(toks) and toks[i + 2].text == "'"):
            zero = "0" if nxt.text == "1" else nxt.text[:-1] + "0"
            return replace_tok(line.code, nxt, zero)
    return None


def op_flip_bit(line, excluded):
    for i, tok in enumerate(line.toks):
        if usable(line, excluded, i) and tok.text in ("1'b1", "1'b0"):
            return replace_tok(line.code, tok, "1'b0" if tok.text == "1'b1" else "1'b1")
    return None


def operand_span(toks, start):
    """End index (exclusive) of the operand of a binary | starting at start."""
    depth = 0
    i = start
    stop = {"|", "||", "&&", "?", ":", ",", ";"}
    while i < len(toks):
        text = toks[i].text
        if text in OPEN:
            depth += 1
        elif text in CLOSE:
            if depth == 0:
                break
            depth -= 1
        elif depth == 0 and text in stop:
            break
        i += 1
    if depth != 0 or i == start:
        return None
    return i


def op_drop_or(line, excluded):
    toks = line.toks
    for i, tok in enumerate(toks):
        if not usable(line, excluded, i) or tok.text != "|":
            continue
        prev = toks[i - 1] if i > 0 else line.prev_tok
        if not operand_end(prev):
            continue
        end = operand_span(toks, i + 1)
        if end is None or any(j in excluded for j in range(i, end)):
            continue
        code = line.code
        cut_start = toks[i - 1].end if i > 0 else tok.start
        cut_end = toks[end - 1].end
        if i == 0:
            cut_end = toks[end].start if end < len(toks) else len(code)
        return code[:cut_start] + code[cut_end:]
    return None


def op_swap_ternary(line, excluded):
    toks = line.toks
    for i, tok in enumerate(toks):
        if tok.text != "?" or i in excluded:
            continue
        depth = 0
        nest = 0
        colon = None
        for j in range(i + 1, len(toks)):
            text = toks[j].text
            if text in OPEN:
                depth += 1
            elif text in CLOSE:
                depth -= 1
                if depth < 0:
                    break
            elif depth == 0 and text == "?":
                nest += 1
            elif depth == 0 and text == ":":
                if nest == 0:
                    colon = j
                    break
                nest -= 1
        if colon is None or colon == i + 1:
            continue
        depth = 0
        end = None
        for j in range(colon + 1, len(toks)):
            text = toks[j].text
            if text in OPEN:
                depth += 1
            elif text in CLOSE:
                if depth == 0:
                    end = j
                    break
                depth -= 1
            elif depth == 0 and text in (",", ";"):
                end = j
                break
        if end is None or end == colon + 1:
            continue
        code = line.code
        first = code[toks[i + 1].start:toks[colon - 1].end]
        second = code[toks[colon + 1].start:toks[end - 1].end]
        if first.strip() == second.strip():
            continue
        return (code[:toks[i + 1].start] + second + code[toks[colon - 1].end:toks[colon + 1].start]
                + first + code[toks[end - 1].end:])
    return None


def op_stuck_zero(line, excluded):
    if line.role != "assign" or not line.head or not line.complete:
        return None
    if not (lhs_words(line.lhs) & STUCK_WORDS):
        return None
    toks = line.toks
    if line.assign_index is not None:
        start = line.assign_index + 1
        end = len(toks) - 1 if toks[-1].text == ";" else None
    elif toks[0].text == ".":
        start = 3
        end = match_close(toks, 2)
    else:
        return None
    if end is None or end <= start:
        return None
    rhs = toks[start:end]
    if len(rhs) == 1 and rhs[0].kind == "num":
        return None
    if toks[0].text == ".":
        # An instance port may be an output, which cannot be tied
        return None
    code = line.code
    return code[:toks[start].start] + "'0" + code[toks[end - 1].end:]


def op_drop_not(line, excluded):
    toks = line.toks
    for i, tok in enumerate(toks):
        if usable(line, excluded, i) and tok.text in ("!", "~"):
            return line.code[:tok.start] + line.code[tok.end:]
    return None


def op_add_sub(line, excluded):
    toks = line.toks
    for i, tok in enumerate(toks):
        if not usable(line, excluded, i) or tok.text not in ("+", "-"):
            continue
        prev = toks[i - 1] if i > 0 else line.prev_tok
        if operand_end(prev):
            return replace_tok(line.code, tok, "-" if tok.text == "+" else "+")
    return None


def op_and_xor(line, excluded):
    toks = line.toks
    for i, tok in enumerate(toks):
        if not usable(line, excluded, i) or tok.text not in ("&", "^"):
            continue
        prev = toks[i - 1] if i > 0 else line.prev_tok
        if operand_end(prev):
            return replace_tok(line.code, tok, "|" if tok.text == "&" else "~^")
    return None


def op_shift(line, excluded):
    for i, tok in enumerate(line.toks):
        if usable(line, excluded, i) and tok.text in ("<<", ">>"):
            return replace_tok(line.code, tok, ">>" if tok.text == "<<" else "<<")
    return None


# Fixed order: the first operator that applies to a line is its fault
OPERATORS = [
    ("invert-cond", op_invert_cond),
    ("and-or", op_swap_logic),
    ("eq-ne", op_eq_ne),
    ("lt-le", op_lt_le),
    ("one-zero", op_one_zero),
    ("flip-bit", op_flip_bit),
    ("drop-or-term", op_drop_or),
    ("swap-ternary", op_swap_ternary),
    ("stuck-zero", op_stuck_zero),
    ("drop-not", op_drop_not),
    ("add-sub", op_add_sub),
    ("and-xor", op_and_xor),
    ("shift", op_shift),
]


def pick_operator(line):
    excluded = excluded_ranges(line.toks)
    for name, func in OPERATORS:
        code = func(line, excluded)
        if code is not None and code != line.code:
            return name, code
    return None, None


def reset_target(path, reset_set):
    """True when the target or a struct holding it is reset."""
    parts = path.split(".")
    return any(".".join(parts[:n]) in reset_set for n in range(1, len(parts) + 1))


def lhs_base(lhs):
    match = re.match(r"\s*([A-Za-z_]\w*)", lhs)
    return match.group(1) if match else ""


def tested_names(lines):
    """Names read by if and case conditions and by ternary selects."""
    names = set()
    for line in lines:
        toks = line.toks
        if line.role == "cond" and not line.reset_cond:
            names.update(t.text for t in toks if t.kind == "id")
            continue
        for i, tok in enumerate(toks):
            if tok.text != "?":
                continue
            depth = 0
            for j in range(i - 1, -1, -1):
                text = toks[j].text
                if text in CLOSE:
                    depth += 1
                elif text in OPEN:
                    if depth == 0:
                        break
                    depth -= 1
                elif depth == 0 and text in ASSIGN_OPS | {":", ",", "?"}:
                    break
                elif toks[j].kind == "id":
                    names.add(text)
    return names


ELAB_KW = {"localparam", "parameter", "module", "typedef"}


def elaboration_functions(analysed):
    """Functions called only while computing parameters (macro choice, tables)."""
    defined = set()
    for lines in analysed.values():
        for line in lines:
            if line.func:
                defined.add(line.func)
    calls = []
    for lines in analysed.values():
        for line in lines:
            if line.kw == "function":
                continue
            toks = line.toks
            for i, tok in enumerate(toks[:-1]):
                if tok.kind == "id" and tok.text in defined and toks[i + 1].text == "(":
                    if line.kw in ELAB_KW:
                        context = None
                    elif line.func:
                        context = line.func
                    else:
                        context = "logic"
                    calls.append((tok.text, context))
    logic = set()
    changed = True
    while changed:
        changed = False
        for callee, context in calls:
            if callee not in logic and (context == "logic" or context in logic):
                logic.add(callee)
                changed = True
    return defined - logic


def candidates():
    """Every drawable line as (unit, file, line, kind, operator, old, new)."""
    found = []
    analysed = {}
    for path in sorted((ROOT / "rtl").glob("gy_*.sv")):
        if not path.name.endswith("_chk.sv"):
            analysed[path] = analyse(path)
    elab_only = elaboration_functions(analysed)
    for path, lines in analysed.items():
        name = path.name
        if name in EXCLUDED_FILES:
            continue
        unit = unit_of(name)
        if unit is None:
            sys.exit(f"mutants: {name} belongs to no unit, add it to UNIT_PREFIX")
        for line in lines:
            if line.func in elab_only:
                line.skip = True
        reset_set = {lhs_path(l.lhs) for l in lines if l.in_reset and l.role == "assign"
                     and l.head and l.lhs}
        tested = tested_names(lines)
        for line in lines:
            if line.skip or line.role is None or line.reset_cond or not line.toks:
                continue
            if "\t" in line.text:
                continue
            if line.role == "cond":
                kind = "control"
            elif lhs_words(line.lhs) & CONTROL_WORDS or lhs_base(line.lhs) in tested \
                    or reset_target(lhs_path(line.lhs), reset_set):
                kind = "control"
            else:
                kind = "datapath"
            operator, code = pick_operator(line)
            if operator is None:
                continue
            indent = len(line.text) - len(line.text.lstrip())
            old = line.text.strip()
            new = (line.text[:indent] + code + line.comment).strip()
            rel = f"rtl/{name}"
            found.append((unit, rel, line.number, kind, operator, old, new))
    return found


# ---- Table -----------------------------------------------------------------------


def read_table(path=TABLE):
    rows = []
    if not path.exists():
        return rows
    for text in path.read_text().split("\n"):
        if not text or text.startswith("#"):
            continue
        fields = text.split("\t")
        if fields[0] == "id":
            continue
        if len(fields) != len(COLUMNS):
            sys.exit(f"mutants: bad row in {path}: {text!r}")
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def write_table(rows, path=TABLE):
    out = TABLE_NOTE + ["\t".join(COLUMNS)]
    for row in rows:
        out.append("\t".join(str(row[c]) for c in COLUMNS))
    path.write_text("\n".join(out) + "\n")


def seed_file(round_number):
    name = "seed.bin" if round_number == 1 else f"seed{round_number}.bin"
    path = MUTANT_DIR / name
    data = bytearray()
    counter = 0
    text = SEED_TEXT.format(round=round_number).encode()
    while len(data) < SEED_BYTES:
        data += hashlib.sha256(text + counter.to_bytes(4, "big")).digest()
        counter += 1
    data = bytes(data[:SEED_BYTES])
    if path.exists():
        if path.read_bytes() != data:
            sys.exit(f"mutants: {path} differs from the bytes of its seed text")
    else:
        path.write_bytes(data)
    return path


def cmd_draw(args):
    rows = read_table()
    if rows and not args.add:
        sys.exit("mutants: the table exists, lines are drawn once (use --add for a later draw)")
    round_number = len(list(MUTANT_DIR.glob("seed*.bin"))) + 1 if rows else 1
    seed = seed_file(round_number)

    taken = {(r["file"], r["old"]) for r in rows}
    pool = [c for c in candidates() if (c[1], c[5]) not in taken]
    listing = MUTANT_DIR / f"candidates{round_number}.txt"
    listing.write_text("".join(f"{c[1]}:{c[2]}:{c[3]}\n" for c in pool))
    shuffled = subprocess.run(["shuf", f"--random-source={seed}", str(listing)],
                              check=True, capture_output=True, text=True).stdout.split()
    by_key = {f"{c[1]}:{c[2]}:{c[3]}": c for c in pool}
    picked = {"control": [], "datapath": []}
    for key in shuffled:
        cand = by_key[key]
        if len(picked[cand[3]]) < args.per_kind:
            picked[cand[3]].append(cand)
    drawn = picked["control"] + picked["datapath"]
    drawn.sort(key=lambda c: (c[1], c[2]))
    next_id = 1 + max((int(r["id"][1:]) for r in rows), default=0)
    for cand in drawn:
        unit, rel, number, kind, operator, old, new = cand
        rows.append({"id": f"M{next_id:02d}", "unit": unit, "file": rel, "line": number,
                     "kind": kind, "operator": operator, "old": old, "new": new,
                     "tests": unit_tests(unit), "status": "not run"})
        next_id += 1
    write_table(rows)
    counts = {k: len(v) for k, v in picked.items()}
    print(f"drew {counts['control']} control and {counts['datapath']} datapath lines "
          f"from {len(pool)} candidates with {seed.name}")


def cmd_candidates(args):
    pool = candidates()
    for cand in pool:
        print("\t".join(str(c) for c in cand))
    kinds = {}
    for cand in pool:
        kinds[cand[3]] = kinds.get(cand[3], 0) + 1
    print(f"# {len(pool)} candidates: {kinds}", file=sys.stderr)


# ---- Applying a row ----------------------------------------------------------------


def squeeze(text):
    return re.sub(r"\s+", " ", text.strip())


def locate(row, tree):
    """Line index of the row's old text in the copy, and a note if it moved.

    Blanks are compared collapsed, because the formatter realigns columns.
    """
    path = tree / row["file"]
    if not path.exists():
        return None, "file gone"
    lines = path.read_text().split("\n")
    number = int(row["line"])
    old = squeeze(row["old"])
    if 0 < number <= len(lines) and squeeze(lines[number - 1]) == old:
        return number - 1, ""
    hits = [i for i, text in enumerate(lines) if squeeze(text) == old]
    if len(hits) == 1:
        return hits[0], f"moved to line {hits[0] + 1}"
    if hits:
        return None, f"line gone ({len(hits)} identical lines)"
    return None, "line gone"


def apply_row(row, tree):
    index, note = locate(row, tree)
    if index is None:
        return False, note
    path = tree / row["file"]
    lines = path.read_text().split("\n")
    text = lines[index]
    indent = text[:len(text) - len(text.lstrip())]
    lines[index] = indent + row["new"]
    path.write_text("\n".join(lines))
    return True, note


def copy_tree(dest):
    if dest.exists():
        shutil.rmtree(dest)
    dest.mkdir(parents=True)
    ignore = shutil.ignore_patterns("__pycache__", "*.pyc")
    for name in ("rtl", "dv", "scripts"):
        shutil.copytree(ROOT / name, dest / name, ignore=ignore, symlinks=True)
    shutil.copy2(ROOT / "Makefile", dest / "Makefile")


# ---- Running -----------------------------------------------------------------------

FAIL_RE = re.compile(r"^FAIL: (\S+) \((.*)\)\s*$")
BUILD_FAIL_RE = re.compile(r"^FAIL: (dv/\S+.*\bbuild\b.*)$")
MAKE_ERR_RE = re.compile(r"^make(?:\[\d+\])?: \*\*\* \[(?:[^\]]*?:\d+: )?([^\]]+)\] (?:Error|Killed)")
NO_RULE_RE = re.compile(r"No rule to make target '([^']+)'")


def run_make(tree, tests, args, log):
    env = {k: v for k, v in os.environ.items()
           if k not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES", "MAKE_TERMOUT",
                        "MAKE_TERMERR")}
    build = tree / "build"
    cmd = ["make", "-k", f"-j{args.jobs}", f"BUILD_DIR={build}",
           f"VERILATOR={args.verilator} -Wno-fatal", f"PYTHON={args.python}"] + tests
    started = time.monotonic()
    stopped = False
    timed_out = False
    with open(log, "w") as out:
        proc = subprocess.Popen(cmd, cwd=tree, stdout=out, stderr=subprocess.STDOUT, env=env,
                                start_new_session=True)
        while True:
            try:
                proc.wait(timeout=2)
                break
            except subprocess.TimeoutExpired:
                pass
            if time.monotonic() - started > args.limit:
                timed_out = True
            elif not args.all:
                outcome, _ = parse_make(log.read_text(errors="replace"), tests, False)
                stopped = "fail" in outcome.values()
            if timed_out or stopped:
                stop_group(proc)
                break
    elapsed = time.monotonic() - started
    text = log.read_text(errors="replace")
    return parse_make(text, tests, timed_out, stopped), elapsed


def stop_group(proc):
    """End the make started for one row, with every process below it."""
    try:
        os.killpg(proc.pid, signal.SIGTERM)
        proc.wait(timeout=20)
    except subprocess.TimeoutExpired:
        os.killpg(proc.pid, signal.SIGKILL)
        proc.wait()
    except ProcessLookupError:
        proc.wait()


def parse_make(text, tests, timed_out, stopped=False):
    """Outcome of each test: pass, fail, timeout, nobuild, skipped or missing."""
    outcome = {t: "missing" for t in tests}
    reason = {t: "" for t in tests}
    builds = []
    for line in text.split("\n"):
        match = BUILD_FAIL_RE.match(line)
        if match:
            builds.append(re.sub(r",? see \S+", "", match.group(1)))
            continue
        match = FAIL_RE.match(line)
        if match and match.group(1) in outcome:
            name, why = match.groups()
            if why.startswith("timed out"):
                outcome[name] = "timeout"
            elif re.match(r"exit status 12[67]\b", why):
                # The simulator was never built
                outcome[name] = "nobuild"
                builds.append("simulator missing")
            else:
                outcome[name] = "fail"
            reason[name] = why
            continue
        match = MAKE_ERR_RE.match(line)
        if match:
            target = match.group(1)
            if target in outcome:
                if outcome[target] in ("missing", "pass"):
                    outcome[target] = "fail"
                    reason[target] = "make error"
            else:
                builds.append(f"make error on {target}")
            continue
        match = NO_RULE_RE.search(line)
        if match:
            builds.append(f"no rule for {match.group(1)}")
            continue
        if line.startswith("PASS: ") and line[6:].strip() in outcome:
            name = line[6:].strip()
            if outcome[name] == "missing":
                outcome[name] = "pass"
    for name in tests:
        if outcome[name] == "missing" and stopped:
            outcome[name] = "skipped"
            reason[name] = "row already killed"
        elif outcome[name] == "missing" and not timed_out and not builds:
            # Fragments that do not use run_test.sh print no PASS line of their own
            outcome[name] = "pass"
        elif outcome[name] == "missing" and timed_out:
            outcome[name] = "timeout"
            reason[name] = "harness time limit"
    if builds:
        for name in tests:
            if outcome[name] not in ("pass", "fail"):
                outcome[name] = "nobuild"
                reason[name] = "; ".join(builds)
    return outcome, reason


def judge(outcome, reason):
    killed = sorted(t for t, o in outcome.items() if o == "fail")
    if killed:
        return "killed", " ".join(killed)
    if any(o == "nobuild" for o in outcome.values()):
        notes = []
        for name, result in outcome.items():
            for note in reason[name].split("; "):
                if result == "nobuild" and note and note not in notes:
                    notes.append(note)
        return "nobuild", "; ".join(notes)
    if any(o == "timeout" for o in outcome.values()):
        slow = sorted(t for t, o in outcome.items() if o == "timeout")
        return "timeout", " ".join(slow)
    return "survived", ""


def load_units(path):
    if path is None:
        return None
    units = set()
    for text in Path(path).read_text().split("\n"):
        text = text.split("#")[0].strip()
        if text:
            units.add(text)
    return units


def cmd_run(args):
    table_path = Path(args.table)
    rows = read_table(table_path)
    if not rows:
        print(f"FAIL: no rows in {table_path}")
        return 1
    units = load_units(args.units)
    ids = set(args.ids.split(",")) if args.ids else None
    chosen = [r for r in rows
              if (units is None or r["unit"] in units)
              and (ids is None or r["id"] in ids)
              and not r["status"].startswith("removed")]
    waived = [r for r in rows if r["status"].startswith("waived")]
    work = Path(args.work).resolve()
    work.mkdir(parents=True, exist_ok=True)
    logs = work / "logs"
    logs.mkdir(exist_ok=True)

    # Baseline: the unmodified copy must pass every test used as evidence
    tests = []
    for row in chosen:
        for name in row["tests"].split():
            if name != "pending" and name not in tests:
                tests.append(name)
    base_ok = set()
    if tests:
        base = work / "base"
        copy_tree(base)
        (outcome, reason), elapsed = run_make(base, tests, args, logs / "base.make.log")
        base_ok = {t for t, o in outcome.items() if o == "pass"}
        for name in tests:
            if name not in base_ok:
                print(f"BASELINE FAIL: {name} ({outcome[name]} {reason[name]})".rstrip())
        print(f"baseline: {len(base_ok)} of {len(tests)} tests pass ({elapsed:.0f} s)")
        if not args.keep:
            shutil.rmtree(base, ignore_errors=True)

    results = []
    for row in chosen:
        row_tests = [t for t in row["tests"].split() if t in base_ok]
        dropped = [t for t in row["tests"].split() if t not in base_ok]
        tree = work / row["id"]
        note = ""
        if not row_tests:
            result, detail = "notrun", "no test of the row passes unmodified"
        else:
            copy_tree(tree)
            applied, note = apply_row(row, tree)
            if not applied:
                result, detail, note = "linegone", note, ""
            else:
                log = logs / f"{row['id']}.make.log"
                (outcome, reason), elapsed = run_make(tree, row_tests, args, log)
                result, detail = judge(outcome, reason)
                result_dir = tree / "build" / "results"
                if result_dir.exists():
                    keep_logs = logs / row["id"]
                    if keep_logs.exists():
                        shutil.rmtree(keep_logs)
                    shutil.copytree(result_dir, keep_logs)
                if result == "timeout":
                    detail += f" after {elapsed:.0f} s"
            if not args.keep:
                shutil.rmtree(tree, ignore_errors=True)
        if dropped:
            note = (note + "; " if note else "") + "baseline fails: " + " ".join(dropped)
        results.append((row, result, detail, note))
        print(f"{row['id']} {row['unit']:8s} {result:8s} {detail}" + (f" [{note}]" if note else ""))
        sys.stdout.flush()

    write_results(work / "results.tsv", results)
    if args.record:
        record(rows, results, table_path)

    passed = sum(1 for _, result, _, _ in results if result == "killed")
    failed = len(results) - passed
    bad = []
    for row, result, detail, _ in results:
        if result == "killed":
            continue
        status = row["status"]
        if result == "survived" and (status.startswith("waived") or status.startswith("equivalent")):
            continue
        bad.append(f"{row['id']} {result}")
    if len(waived) > WAIVER_LIMIT:
        bad.append(f"{len(waived)} waived rows, at most {WAIVER_LIMIT} allowed")
    for item in bad:
        print(f"FAIL: mutant {item}")
    print(f"{passed} passed, {failed} failed")
    return 1 if bad else 0


def write_results(path, results):
    out = ["id\tunit\tresult\tdetail\tnote"]
    for row, result, detail, note in results:
        out.append(f"{row['id']}\t{row['unit']}\t{result}\t{detail}\t{note}")
    path.write_text("\n".join(out) + "\n")


def record(rows, results, table_path):
    by_id = {row["id"]: (result, detail, note) for row, result, detail, note in results}
    for row in rows:
        if row["id"] not in by_id:
            continue
        result, detail, note = by_id[row["id"]]
        status = row["status"]
        if result == "killed":
            row["status"] = f"killed: {detail}"
        elif result == "survived":
            if not (status.startswith("waived") or status.startswith("equivalent")):
                row["status"] = "survived"
        elif result == "timeout":
            row["status"] = f"timeout, no kill: {detail}"
        elif result == "nobuild":
            row["status"] = f"removed: does not build ({detail})"
        elif result == "linegone":
            row["status"] = f"removed: {detail}"
        elif result == "notrun":
            row["status"] = f"not run: {detail}"
        if note.startswith("moved") and row["status"].startswith(("killed", "survived")):
            row["status"] += f" ({note.split(';')[0]})"
    write_table(rows, table_path)
    if table_path.resolve() == TABLE.resolve():
        write_readme_results(rows)


RESULTS_BEGIN = ".. results begin"
RESULTS_END = ".. results end"


def write_readme_results(rows):
    if not README.exists():
        return
    text = README.read_text()
    if RESULTS_BEGIN not in text or RESULTS_END not in text:
        return
    head, rest = text.split(RESULTS_BEGIN, 1)
    _, tail = rest.split(RESULTS_END, 1)
    width_id = max(len("Row"), *(len(r["id"]) for r in rows))
    width_unit = max(len("Unit"), *(len(r["unit"]) for r in rows))
    width_kind = len("datapath")
    width_op = max(len("Operator"), *(len(r["operator"]) for r in rows))
    results = [short_status(r["status"]) for r in rows]
    width_res = max(len("Result"), *(len(s) for s in results))
    widths = [width_id, width_unit, width_kind, width_op, width_res]
    rule = "  ".join("=" * w for w in widths)
    lines = [RESULTS_BEGIN, "", rule,
             "  ".join(h.ljust(w) for h, w in
                       zip(["Row", "Unit", "Kind", "Operator", "Result"], widths)).rstrip(),
             rule]
    for row, res in zip(rows, results):
        cells = [row["id"], row["unit"], row["kind"], row["operator"], res]
        lines.append("  ".join(c.ljust(w) for c, w in zip(cells, widths)).rstrip())
    lines += [rule, "", RESULTS_END]
    README.write_text(head + "\n".join(lines) + tail)


def short_status(status):
    if status.startswith("killed"):
        names = status.split(":", 1)[1].split()
        names = [n.split(" (")[0] for n in names if not n.startswith("(")]
        first = names[0] if names else ""
        more = f" and {len(names) - 1} more" if len(names) > 1 else ""
        return f"killed by {first}{more}"
    if status.startswith("removed: does not build"):
        return "removed, does not build"
    if status.startswith("removed"):
        return "removed, line gone"
    if status.startswith("not run:"):
        return "not run, baseline fails"
    if status.startswith("timeout"):
        return "time-out, no kill"
    return status.split(":")[0]


def cmd_check(args):
    rows = read_table(Path(args.table))
    status = 0
    for row in rows:
        if row["status"].startswith("removed"):
            continue
        index, note = locate(row, ROOT)
        where = f"line {index + 1}" if index is not None else "missing"
        flag = "" if index is not None and not note else f" ({note})"
        if index is None:
            status = 1
        print(f"{row['id']} {row['file']}:{row['line']} {where}{flag}")
    return status


def main():
    parser = argparse.ArgumentParser(description="one-line RTL mutants for the unit tests")
    sub = parser.add_subparsers(dest="command", required=True)

    draw = sub.add_parser("draw", help="draw lines and write the table")
    draw.add_argument("--add", action="store_true", help="a later draw that only adds rows")
    draw.add_argument("--per-kind", type=int, default=PER_KIND)

    sub.add_parser("candidates", help="list every drawable line")

    check = sub.add_parser("check", help="find each row's line in the tree")
    check.add_argument("--table", default=str(TABLE))

    run = sub.add_parser("run", help="apply each row to a copy and run its tests")
    run.add_argument("--table", default=str(TABLE))
    run.add_argument("--units", default=None, help="file naming the units to run")
    run.add_argument("--ids", default=None, help="comma-separated row ids")
    run.add_argument("--work", default="build/mutants")
    run.add_argument("--jobs", type=int, default=2)
    run.add_argument("--limit", type=int, default=900, help="seconds per mutant")
    run.add_argument("--verilator", default="verilator")
    run.add_argument("--python", default=sys.executable)
    run.add_argument("--record", action="store_true",
                     help="write the results into the table and the README")
    run.add_argument("--keep", action="store_true", help="keep the copies")
    run.add_argument("--all", action="store_true",
                     help="run every test of a row, not only up to the first kill")

    args = parser.parse_args()
    if args.command == "draw":
        return cmd_draw(args) or 0
    if args.command == "candidates":
        return cmd_candidates(args) or 0
    if args.command == "check":
        return cmd_check(args)
    return cmd_run(args)


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""DFA table and test case builder

Usage: dfa_build.py CASE.json OUTDIR, or dfa_build.py --selftest. The output files and
their formats are listed in write_case().
"""

import argparse
import json
import os
import random
import re
import sys
from re import _compiler as sre_compile
from re import _parser as sre_parse

ALL_BYTES = (1 << 256) - 1
MAX_CLASSES = 64
MAX_STATES = 1 << 16
MAX_SEG_BYTES = 65535
CTX_BASE = 0x8000_0000
NUM_GROUPS = 16
NUM_PROFILES = 64
HOT_STATE_OFFSET = 0x24
HOT_STATE_VALID = 1 << 31
REGS_PKG = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "rtl", "pkg", "txd_regs_pkg.sv")


def register_map():
    """Hex constants of the register package, by name."""
    with open(REGS_PKG) as f:
        text = f.read()
    return {name: int(value.replace("_", ""), 16)
            for name, value in re.findall(r"localparam\s+\w+\s+(\w+)\s*=\s*\d*'h([0-9A-Fa-f_]+)\s*;", text)}


class BuildError(Exception):
    pass


def log(message):
    print(f"dfa_build: {message}", flush=True)


# ---------------------------------------------------------------------------
# Regex subset parser

def mask_of(byte_values):
    mask = 0
    for value in byte_values:
        mask |= 1 << value
    return mask


def mask_range(low, high):
    return mask_of(range(low, high + 1))


DIGITS = mask_range(0x30, 0x39)
WORD = DIGITS | mask_range(0x41, 0x5A) | mask_range(0x61, 0x7A) | mask_of([0x5F])
SPACE = mask_of([0x20, 0x09, 0x0A, 0x0B, 0x0C, 0x0D])
SIMPLE_ESCAPES = {"n": 0x0A, "t": 0x09, "r": 0x0D, "f": 0x0C, "v": 0x0B, "0": 0x00}
CLASS_ESCAPES = {"d": DIGITS, "D": ALL_BYTES & ~DIGITS, "w": WORD, "W": ALL_BYTES & ~WORD,
                 "s": SPACE, "S": ALL_BYTES & ~SPACE}


class Parser:
    """Recursive-descent parser giving a tuple tree: ("set", mask), ("cat", items),
    ("alt", items), ("star", node), ("plus", node), ("opt", node)."""

    def __init__(self, text):
        self.text = text
        self.pos = 0

    def fail(self, message):
        raise BuildError(f"regex {self.text!r} at {self.pos}: {message}")

    def peek(self):
        return self.text[self.pos] if self.pos < len(self.text) else None

    def take(self):
        char = self.peek()
        if char is None:
            self.fail("unexpected end")
        self.pos += 1
        return char

    def parse(self):
        node = self.alternation()
        if self.peek() is not None:
            self.fail(f"unexpected {self.peek()!r}")
        return node

    def alternation(self):
        items = [self.concatenation()]
        while self.peek() == "|":
            self.pos += 1
            items.append(self.concatenation())
        return items[0] if len(items) == 1 else ("alt", items)

    def concatenation(self):
        items = []
        while self.peek() not in (None, "|", ")"):
            items.append(self.repetition())
        return ("cat", items)

    def repetition(self):
        node = self.atom()
        while self.peek() in ("*", "+", "?"):
            node = ({"*": "star", "+": "plus", "?": "opt"}[self.take()], node)
        return node

    def escape_value(self):
        char = self.take()
        if char in SIMPLE_ESCAPES:
            return SIMPLE_ESCAPES[char]
        if char == "x":
            digits = self.text[self.pos:self.pos + 2]
            if len(digits) != 2 or any(d not in "0123456789abcdefABCDEF" for d in digits):
                self.fail("bad \\x escape")
            self.pos += 2
            return int(digits, 16)
        if char.isalnum():
            self.fail(f"unsupported escape \\{char}")
        return self.byte_value(char)

    def byte_value(self, char):
        if ord(char) > 0xFF:
            self.fail(f"character {char!r} is not a byte")
        return ord(char)

    def atom(self):
        char = self.take()
        if char == "(":
            if self.text.startswith("?:", self.pos):
                self.pos += 2
            node = self.alternation()
            if self.take() != ")":
                self.fail("missing )")
            return node
        if char == "[":
            return ("set", self.bracket())
        if char == ".":
            return ("set", ALL_BYTES)
        if char == "\\":
            if self.peek() in CLASS_ESCAPES:
                return ("set", CLASS_ESCAPES[self.take()])
            return ("set", 1 << self.escape_value())
        if char in "*+?{}":
            self.fail(f"nothing to repeat or unsupported {char!r}")
        if char in ")]":
            self.fail(f"unbalanced {char!r}")
        return ("set", 1 << self.byte_value(char))

    def bracket_value(self):
        char = self.take()
        if char == "\\":
            if self.peek() in CLASS_ESCAPES:
                return None, CLASS_ESCAPES[self.take()]
            return self.escape_value(), None
        return self.byte_value(char), None

    def bracket(self):
        negate = self.peek() == "^"
        if negate:
            self.pos += 1
        mask = 0
        first = True
        while True:
            if self.peek() == "]" and not first:
                self.pos += 1
                break
            first = False
            low, low_set = self.bracket_value()
            if low_set is not None:
                mask |= low_set
                continue
            if self.peek() == "-" and self.text[self.pos + 1:self.pos + 2] not in ("]", ""):
                self.pos += 1
                high, high_set = self.bracket_value()
                if high_set is not None or high < low:
                    self.fail("bad range")
                mask |= mask_range(low, high)
            else:
                mask |= 1 << low
        return (ALL_BYTES & ~mask) if negate else mask


def parse_regex(text):
    return Parser(text).parse()


# ---------------------------------------------------------------------------
# NFA and DFA construction

class Nfa:
    def __init__(self):
        self.edges = []
        self.epsilon = []
        self.final = {}

    def new_state(self):
        self.edges.append([])
        self.epsilon.append([])
        return len(self.edges) - 1

    def build(self, node):
        """Return (entry, exit) of a Thompson fragment."""
        kind = node[0]
        entry = self.new_state()
        if kind == "set":
            exit_state = self.new_state()
            if node[1]:
                self.edges[entry].append((node[1], exit_state))
        elif kind == "cat":
            current = entry
            for item in node[1]:
                start, end = self.build(item)
                self.epsilon[current].append(start)
                current = end
            exit_state = current
        elif kind == "alt":
            exit_state = self.new_state()
            for item in node[1]:
                start, end = self.build(item)
                self.epsilon[entry].append(start)
                self.epsilon[end].append(exit_state)
        else:
            start, end = self.build(node[1])
            exit_state = self.new_state()
            self.epsilon[entry].append(start)
            self.epsilon[end].append(exit_state)
            if kind in ("star", "plus"):
                self.epsilon[end].append(start)
            if kind in ("star", "opt"):
                self.epsilon[entry].append(exit_state)
        return entry, exit_state

    def closure(self, states):
        stack = list(states)
        seen = set(states)
        while stack:
            state = stack.pop()
            for target in self.epsilon[state]:
                if target not in seen:
                    seen.add(target)
                    stack.append(target)
        return frozenset(seen)

    def masks(self):
        return {mask for edges in self.edges for mask, _ in edges}


def byte_classes(masks):
    """Partition the 256 byte values so that every mask is a union of classes."""
    classes = [ALL_BYTES]
    for mask in masks:
        split = []
        for cls in classes:
            inside = cls & mask
            outside = cls & ~mask
            split += [part for part in (inside, outside) if part]
        classes = split
    classes.sort(key=lambda cls: (cls & -cls).bit_length())
    class_map = [0] * 256
    for index, cls in enumerate(classes):
        for value in range(256):
            if cls >> value & 1:
                class_map[value] = index
    return len(classes), class_map


class Dfa:
    """Unanchored DFA of a rule group: next_state[state][class], accepts[state]."""

    def __init__(self, rules):
        self.rules = rules
        nfa = Nfa()
        root = nfa.new_state()
        for rule_id, text in rules:
            start, end = nfa.build(parse_regex(text))
            nfa.epsilon[root].append(start)
            nfa.final.setdefault(end, set()).add(rule_id)
        self.num_classes, self.class_map = byte_classes(nfa.masks())
        if self.num_classes > MAX_CLASSES:
            raise BuildError(f"{self.num_classes} byte classes, at most {MAX_CLASSES} are allowed")
        representatives = [self.class_map.index(cls) for cls in range(self.num_classes)]

        # Run the subset construction with the root in every state, which makes the scan unanchored.
        # A state is keyed by its NFA states outside the root closure, because the closure is in all of them.
        root_closure = nfa.closure([root])
        root_accepts = {rule for state in root_closure for rule in nfa.final.get(state, ())}
        root_moves = [nfa.closure({target for state in root_closure for mask, target in nfa.edges[state]
                                   if mask >> value & 1}) - root_closure for value in representatives]
        states = {frozenset(): 0}
        order = [frozenset()]
        self.next_state = []
        self.accepts = []
        index = 0
        while index < len(order):
            current = order[index]
            index += 1
            row = []
            for cls, value in enumerate(representatives):
                targets = {target for state in current for mask, target in nfa.edges[state] if mask >> value & 1}
                key = (nfa.closure(targets) - root_closure) | root_moves[cls]
                if key not in states:
                    if len(order) >= MAX_STATES:
                        raise BuildError(f"more than {MAX_STATES} DFA states")
                    states[key] = len(order)
                    order.append(key)
                row.append(states[key])
            self.next_state.append(row)
            self.accepts.append(sorted(root_accepts | {rule for state in current for rule in nfa.final.get(state, ())}))
        self.num_states = len(order)
        self.state_bits = max(1, (self.num_states - 1).bit_length())
        self.row_shift = max(0, (self.num_classes - 1).bit_length())

    def renumber(self, order):
        """Give the states new numbers: order lists old state numbers in their new order, and the
        states it leaves out follow in their present order. The start state must stay 0."""
        seen = set()
        sequence = []
        for state in list(order) + list(range(self.num_states)):
            if state not in seen:
                seen.add(state)
                sequence.append(state)
        if sequence[0] != 0:
            raise BuildError("renumbering moves the start state")
        number = {old: new for new, old in enumerate(sequence)}
        self.next_state = [[number[target] for target in self.next_state[old]] for old in sequence]
        self.accepts = [self.accepts[old] for old in sequence]

    def trie_order(self, rules):
        """States in the order that walking the rules, rule after rule, first reaches them, as a trie
        built rule by rule creates its nodes. A class or wildcard is walked with its lowest byte."""
        order = [0]
        for _, text in rules:
            state = 0
            for mask in fixed_masks(parse_regex(text)):
                state = self.next_state[state][self.class_map[(mask & -mask).bit_length() - 1]]
                order.append(state)
        return order

    def scan(self, data, state=0):
        """Yield (end offset, rule IDs) for every accept, and return the final state."""
        events = []
        for position, value in enumerate(data):
            state = self.next_state[state][self.class_map[value]]
            if self.accepts[state]:
                events.append((position + 1, self.accepts[state]))
        return events, state


# ---------------------------------------------------------------------------
# Independent expectations from Python's re module

def reverse_tree(pattern):
    data = []
    for op, argument in reversed(pattern.data):
        if op in (sre_parse.MAX_REPEAT, sre_parse.MIN_REPEAT):
            low, high, item = argument
            argument = (low, high, reverse_tree(item))
        elif op is sre_parse.SUBPATTERN:
            group, add_flags, del_flags, item = argument
            argument = (group, add_flags, del_flags, reverse_tree(item))
        elif op is sre_parse.BRANCH:
            argument = (argument[0], [reverse_tree(item) for item in argument[1]])
        elif op in (sre_parse.AT, sre_parse.GROUPREF, sre_parse.ASSERT, sre_parse.ASSERT_NOT):
            raise BuildError(f"cannot reverse {op}")
        data.append((op, argument))
    return sre_parse.SubPattern(pattern.state, data)


class RuleMatcher:
    """End offsets of every match of one rule, found by re on the reversed stream."""

    def __init__(self, text):
        pattern = text.encode("latin-1")
        self.forward = re.compile(pattern, re.DOTALL)
        tree = sre_parse.parse(pattern, re.DOTALL)
        self.reverse = sre_compile.compile(reverse_tree(tree), re.DOTALL)
        low, high = tree.getwidth()
        self.max_width = high if high < sre_parse.MAXREPEAT else None
        self.fixed = None
        if low == high and low > 0:
            self.fixed = re.compile(b"(?=(?:" + pattern + b"))", re.DOTALL)
            self.width = low

    def ends(self, data):
        # A rule of fixed width has one end per start, so a forward scan finds them all
        if self.fixed is not None:
            return [match.start() + self.width for match in self.fixed.finditer(data)]
        reversed_data = bytes(reversed(data))
        size = len(data)
        found = []
        for end in range(1, size + 1):
            start = size - end
            limit = size if self.max_width is None else min(size, start + self.max_width)
            if self.reverse.match(reversed_data, start, limit):
                found.append(end)
        return found


def brute_ends(text, data):
    pattern = re.compile(text.encode("latin-1"), re.DOTALL)
    return [end for end in range(1, len(data) + 1)
            if any(pattern.fullmatch(data, start, end) for start in range(end + 1))]


# ---------------------------------------------------------------------------
# Match string generation

SET_CHOICES = {}


def generate(node, rng, depth=0):
    kind = node[0]
    if kind == "set":
        if node[1] not in SET_CHOICES:
            SET_CHOICES[node[1]] = [value for value in range(256) if node[1] >> value & 1]
        return bytes([rng.choice(SET_CHOICES[node[1]])])
    if kind == "cat":
        return b"".join(generate(item, rng, depth) for item in node[1])
    if kind == "alt":
        return generate(rng.choice(node[1]), rng, depth)
    low = 1 if kind == "plus" else 0
    high = 1 if kind == "opt" else (3 if depth < 3 else low)
    return b"".join(generate(node[1], rng, depth + 1) for _ in range(rng.randint(low, max(low, high))))


def shape(node, rng, depth=0):
    """Byte sets of one string of the rule, with its alternatives and repeat counts drawn as in
    generate(). The testbench picks a fresh byte from each set every time it plants the rule."""
    kind = node[0]
    if kind == "set":
        return [node[1]]
    if kind == "cat":
        return [mask for item in node[1] for mask in shape(item, rng, depth)]
    if kind == "alt":
        return shape(rng.choice(node[1]), rng, depth)
    low = 1 if kind == "plus" else 0
    high = 1 if kind == "opt" else (3 if depth < 3 else low)
    return [mask for _ in range(rng.randint(low, max(low, high))) for mask in shape(node[1], rng, depth + 1)]


def fixed_shape(node):
    """True when every string of the rule has the same byte sets, so one shape covers the rule."""
    if node[0] == "set":
        return True
    if node[0] == "cat":
        return all(fixed_shape(item) for item in node[1])
    return False


def fixed_masks(node):
    """Byte sets of a rule whose strings all have the same byte sets."""
    if not fixed_shape(node):
        raise BuildError("the rule has alternatives or repeats")
    return shape(node, None)


def plant_rule_lines(profiles, nodes, seed, shapes_per_rule=8, longest=512):
    """Lines of plant_rules.txt: S INDEX MASK for each byte set, then R SVC RULE INDEX... for each
    shape of every rule of the service class's groups, rules numbered from 0 within the class, or
    A SVC FIRST for a class whose groups are those of the earlier class FIRST."""
    rng = random.Random(seed)
    sets = {}
    lines = []
    first_svc = {}
    for svc, groups in sorted(profiles.items(), key=lambda item: int(item[0])):
        if tuple(groups) in first_svc:
            lines.append(f"A {int(svc):x} {first_svc[tuple(groups)]:x}")
            continue
        first_svc[tuple(groups)] = int(svc)
        number = 0
        for node in (node for gid in groups for node in nodes[gid]):
            count = 1 if fixed_shape(node) else shapes_per_rule
            shapes = {tuple(shape(node, rng)) for _ in range(count)}
            shapes = [masks for masks in sorted(shapes) if 0 < len(masks) <= longest and all(masks)]
            if not shapes:
                continue
            for masks in shapes:
                indexes = [sets.setdefault(mask, len(sets)) for mask in masks]
                lines.append(f"R {int(svc):x} {number:x} " + " ".join(f"{index:x}" for index in indexes))
            number += 1
    return [f"S {index:x} {mask:064x}" for mask, index in sets.items()] + sorted(lines, key=lambda line: line[0] == "A")


# ---------------------------------------------------------------------------
# DRAM image

class Image:
    def __init__(self):
        self.lines = {}
        self.next_free = 0x0001_0000

    def allocate(self, size, align):
        align = max(align, 64)
        address = (self.next_free + align - 1) // align * align
        self.next_free = address + max(size, 1)
        if self.next_free > CTX_BASE:
            raise BuildError("tables do not fit below the context array")
        return address

    def write(self, address, data):
        index = 0
        while index < len(data):
            line, offset = divmod(address + index, 64)
            size = min(64 - offset, len(data) - index)
            self.lines.setdefault(line, bytearray(64))[offset:offset + size] = data[index:index + size]
            index += size

    def read32(self, address):
        line, offset = divmod(address, 64)
        return int.from_bytes(self.lines.get(line, bytes(64))[offset:offset + 4], "little")

    def write32(self, address, value):
        self.write(address, value.to_bytes(4, "little"))

    def dump(self, path):
        with open(path, "w") as out:
            for line in sorted(self.lines):
                out.write(f"{line:x} {bytes(reversed(self.lines[line])).hex()}\n")


def layout_group(image, dfa, list_pct=0, seed=1):
    """Place one group's table, class map and match records and return its descriptor. With
    list_pct, that share of the accepting states with one rule get a list of one rule ID."""
    list_rng = random.Random(seed)
    listed = [len(rules) > 1 or (len(rules) == 1 and list_rng.randrange(100) < list_pct) for rules in dfa.accepts]
    row_bytes = 4 << dfa.row_shift
    table_size = 1 << (dfa.state_bits + dfa.row_shift + 2)
    table_base = image.allocate(table_size, table_size)

    # Write transition rows of the real states
    for state, row in enumerate(dfa.next_state):
        entries = bytearray(row_bytes)
        for cls, target in enumerate(row):
            rules = dfa.accepts[target]
            entry = target | (1 << 24 if rules else 0) | (1 << 25 if listed[target] else 0)
            entries[4 * cls:4 * cls + 4] = entry.to_bytes(4, "little")
        image.write(table_base + state * row_bytes, entries)

    # Write the class map
    class_map = image.allocate(256, 64)
    image.write(class_map, bytes(dfa.class_map))

    # Write match records, then the rule-ID lists behind them
    lists = bytearray()
    records = bytearray(4 * dfa.num_states)
    for state, rules in enumerate(dfa.accepts):
        if rules and not listed[state]:
            record = rules[0]
        elif rules:
            if len(rules) > 255:
                raise BuildError("more than 255 rules accept in one state")
            record = len(rules) << 24 | (len(records) + len(lists))
            for rule in rules:
                lists += rule.to_bytes(2, "little")
        else:
            record = 0
        records[4 * state:4 * state + 4] = record.to_bytes(4, "little")
    match_base = image.allocate(len(records) + len(lists), 64)
    image.write(match_base, records + lists)
    return dict(table_base=table_base, state_bits=dfa.state_bits, row_shift=dfa.row_shift,
                start_state=0, class_map=class_map, match_base=match_base,
                states=dfa.num_states, classes=dfa.num_classes)


# ---------------------------------------------------------------------------
# Traffic generation

def planted_stream(rng, size, rate, nodes):
    """Random bytes with strings generated from the rules planted at the given byte rate."""
    data = bytearray(rng.getrandbits(8) for _ in range(size))
    if not nodes or rate <= 0:
        return data
    target = int(size * rate)
    planted = 0
    attempts = 0
    while planted < target and attempts < 10 * target + 10:
        attempts += 1
        text = generate(rng.choice(nodes), rng)
        if not text or len(text) > size:
            continue
        position = rng.randrange(0, size - len(text) + 1)
        data[position:position + len(text)] = text
        planted += len(text)
    return data


def parse_payload(item, rng):
    if "hex" in item:
        return bytes.fromhex(item["hex"])
    if "random" in item:
        return bytes(rng.getrandbits(8) for _ in range(item["random"]))
    return item.get("text", "").encode("latin-1").decode("unicode_escape").encode("latin-1")


def make_traffic(case, rng, group_nodes, profile_sets):
    """Return the segments in arrival order as dicts (flow, svc, start, end, data, malformed)."""
    queues = []
    for spec in case.get("flows", []):
        svc = spec.get("svc", 0)
        groups = {group for profiles in profile_sets for group in profiles.get(str(svc), [])}
        nodes = [node for group in sorted(groups) for node in group_nodes[group]]
        for index in range(spec["count"]):
            flow = spec.get("first_id", 0) + index * spec.get("id_stride", 1)
            count = rng.randint(*spec.get("segments", [1, 1]))
            sizes = [rng.randint(*spec.get("seg_bytes", [64, 1500])) for _ in range(count)]
            stream = planted_stream(rng, sum(sizes), spec.get("match_rate", 0.0), nodes)
            for value in spec.get("exclude_bytes", []):
                stream = bytearray(byte ^ 1 if byte == value else byte for byte in stream)
            if "first_bytes" in spec and stream:
                prefix = bytes.fromhex(spec["first_bytes"])
                stream[:len(prefix)] = prefix[:len(stream)]
            segments = []
            position = 0
            for number, size in enumerate(sizes):
                segments.append(dict(flow=flow, svc=svc, data=bytes(stream[position:position + size]),
                                     start=int(number == 0 and spec.get("flow_start", True)),
                                     end=int(number == count - 1 and spec.get("flow_end", False)),
                                     malformed=0))
                position += size
            queues.append(segments)

    # Interleave flows in arrival order
    order = []
    while queues:
        weights = [len(queue) for queue in queues]
        pick = rng.choices(range(len(queues)), weights)[0]
        order.append(queues[pick].pop(0))
        if not queues[pick]:
            queues.pop(pick)

    # Add directed segments at their arrival index, or at the end
    for item in case.get("segments", []):
        segment = dict(flow=item["flow"], svc=item.get("svc", 0), data=parse_payload(item, rng),
                       start=int(item.get("start", 0)), end=int(item.get("end", 0)),
                       malformed=int(item.get("malformed", 0)))
        order.insert(item.get("at", len(order)), segment)
    return order


# ---------------------------------------------------------------------------
# Expected matches from re

def expected_matches(case, traffic, slots):
    """Apply the flow and version rules to the arrival order, then find every match end with re.
    Returns the match lines, one (slot, epoch, rescan) per segment and the runs left open."""
    commit_after = case.get("commit_after")
    byte_limit = case.get("byte_limit", 0x0010_0000)
    active = 0
    epochs = [1, 0]
    flows = {}
    runs = []
    verdicts = []

    def new_run(flow, slot, svc):
        groups = slots[slot]["profiles"].get(str(svc), [])
        run = dict(flow=flow, slot=slot, groups=groups, stream=bytearray(), offsets=[], open=True)
        runs.append(run)
        return run

    for index, segment in enumerate(traffic):
        if index == commit_after:
            active = 1
            epochs[1] = 2
        flow = segment["flow"]
        context = flows.get(flow)
        rescan = 0
        if segment["start"] or context is None:
            if context is not None:
                context["run"]["open"] = False
            context = dict(slot=active, svc=segment["svc"], bound=0, length=0)
            context["run"] = new_run(flow, active, segment["svc"])
            flows[flow] = context
        elif context["slot"] != active and context["bound"] >= byte_limit:
            context["run"]["open"] = False
            context.update(slot=active, bound=0)
            context["run"] = new_run(flow, active, context["svc"])
            rescan = 1
        data = segment["data"][:MAX_SEG_BYTES]
        run = context["run"]
        if not segment["malformed"]:
            run["offsets"] += range(context["length"], context["length"] + len(data))
            run["stream"] += data
        context["length"] += len(data)
        context["bound"] += len(data)
        verdicts.append((context["slot"], epochs[context["slot"]], rescan))
        if segment["end"]:
            run["open"] = False
            del flows[flow]

    lines = []
    for run in runs:
        for group in run["groups"]:
            for rule_id, matcher in slots[run["slot"]]["matchers"][group]:
                for end in matcher.ends(bytes(run["stream"])):
                    lines.append((run["flow"], group, rule_id, run["offsets"][end - 1] + 1))
    return lines, verdicts, [run for run in runs if run["open"]]


def random_literals(spec):
    """Rules of random literal strings, for large tables."""
    rng = random.Random(spec.get("seed", 1))
    alphabet = spec.get("alphabet", "abcdefghijklmnopqrstuvwxyzABCDEFGHIJKLMNOPQRSTUVWXYZ0123456789")
    return [(spec["first_id"] + index, "".join(rng.choice(alphabet) for _ in range(spec["length"])))
            for index in range(spec["count"])]


CONTENT_LETTERS = "abcdefghijklmnopqrstuvwxyz"
CONTENT_DIGITS = "0123456789"
CONTENT_PUNCTUATION = " !\"#%&'()*+,-./:;<=>?@_"


def content_rules(spec):
    """Rules in the shape of intrusion-prevention content matches: printable text of 8 to 64
    bytes, letters matched in either case, some with a digit class or a wildcard of one or
    two bytes. Letters are written as a two-byte class, which keeps the byte classes under 64."""
    rng = random.Random(spec.get("seed", 1))
    low, high = spec.get("length", [8, 64])
    class_pct = spec.get("class_pct", 10)
    gap_pct = spec.get("gap_pct", 5)
    alphabet = CONTENT_LETTERS * 3 + CONTENT_DIGITS + CONTENT_PUNCTUATION

    def atom(char):
        if char in CONTENT_LETTERS:
            return f"[{char}{char.upper()}]"
        if char in CONTENT_DIGITS:
            return char
        return "\\" + char

    rules = []
    for index in range(spec["count"]):
        # Draw short lengths more often, as rule sets have them
        length = low + int((high - low + 1) * rng.random() ** 2)
        atoms = [atom(rng.choice(alphabet)) for _ in range(length)]

        # Put a class over a few bytes, or a wildcard of bounded length between two halves
        pick = rng.randrange(100)
        if pick < class_pct and length >= 8:
            span = rng.randint(1, 3)
            first = rng.randint(4, length - span)
            atoms[first:first + span] = ["[0-9]"] * span
        elif pick < class_pct + gap_pct and length >= 12:
            span = rng.randint(1, 2)
            first = rng.randint(5, length - span - 4)
            atoms[first:first + span] = ["."] * span
        rules.append((spec["first_id"] + index, "".join(atoms)))
    return rules


EVEN_ALPHABET = "abcdefghijklmnopqrstuvwxyz0123456789 ./-_:"


def trie_size(trie, atoms):
    """Add the atoms to a trie of dicts and return the number of nodes it added."""
    added = 0
    node = trie
    for atom in atoms:
        if atom not in node:
            node[atom] = {}
            added += 1
        node = node[atom]
    return added


def even_rules(spec):
    """Content rules with every length from 8 to 64 bytes equally likely and every byte drawn
    evenly from EVEN_ALPHABET, letters matched in either case. In class_pct percent of the rules
    the byte before the last is the class [0-9], and in gap_pct percent a one-byte wildcard. Rules
    are added until their trie has more than trie_nodes nodes."""
    rng = random.Random(spec.get("seed", 1))
    low, high = spec.get("length", [8, 64])
    class_pct = spec.get("class_pct", 10)
    gap_pct = spec.get("gap_pct", 5)

    def atom(char):
        if char.isalpha():
            return f"[{char}{char.upper()}]"
        if char.isdigit():
            return char
        return "\\" + char

    rules = []
    trie = {}
    nodes = 1
    while nodes <= spec["trie_nodes"]:
        atoms = [atom(rng.choice(EVEN_ALPHABET)) for _ in range(rng.randint(low, high))]
        pick = rng.randrange(100)
        if pick < class_pct:
            atoms[-2] = "[0-9]"
        elif pick < class_pct + gap_pct:
            atoms[-2] = "."
        nodes += trie_size(trie, atoms)
        rules.append((spec["first_id"] + len(rules), "".join(atoms)))
    return rules


def resting_state(dfa, prefix, rng, length=4096):
    """The state that random bytes after the prefix visit most, other than the start state."""
    _, state = dfa.scan(prefix)
    visits = {}
    for _ in range(length):
        state = dfa.next_state[state][dfa.class_map[rng.getrandbits(8)]]
        if state != 0:
            visits[state] = visits.get(state, 0) + 1
    return max(visits, key=visits.get) if visits else 0


def build_slot(image, spec, slot):
    """Build and place the groups of one slot."""
    result = dict(profiles=spec["profiles"], descriptors={}, nodes={}, matchers={}, dfas={})
    for group in spec["groups"]:
        gid = group["id"]
        rules = [(rule["id"], rule["re"]) for rule in group.get("rules", [])]
        if "literals" in group:
            rules += random_literals(group["literals"])
        if "content" in group:
            rules += content_rules(group["content"])
        if "even" in group:
            rules += even_rules(group["even"])
        if len({rule_id for rule_id, _ in rules}) != len(rules):
            raise BuildError(f"group {gid} repeats a rule ID")
        if any(not 0 <= rule_id < 0xFFFF for rule_id, _ in rules):
            raise BuildError(f"group {gid} has a rule ID outside 0 to 0xFFFE")
        dfa = Dfa(rules)
        if group.get("numbering", "breadth") == "trie":
            dfa.renumber(dfa.trie_order(rules))
        low, high = group.get("states", [0, MAX_STATES])
        if not low <= dfa.num_states <= high:
            raise BuildError(f"group {gid} has {dfa.num_states} states, the case asks for {low} to {high}")
        result["dfas"][gid] = dfa
        result["descriptors"][gid] = d = layout_group(image, dfa, group.get("list_pct", 0), gid)
        if "hot_prefix" in group:
            prefix = group["hot_prefix"].encode("latin-1").decode("unicode_escape").encode("latin-1")
            d["hot_state"] = resting_state(dfa, prefix, random.Random(gid))
            log(f"slot {slot} group {gid}: resting state {d['hot_state']} after {prefix!r}")
        result["nodes"][gid] = [parse_regex(text) for _, text in rules]
        result["matchers"][gid] = [(rule_id, RuleMatcher(text)) for rule_id, text in rules]
        log(f"slot {slot} group {gid}: {len(rules)} rules, {d['states']} states, {d['classes']} classes, "
            f"table 0x{d['table_base']:x}, class map 0x{d['class_map']:x}, match 0x{d['match_base']:x}")
    return result


def slot_writes(regs, slot, built, empty_map):
    """Register writes of one slot's group descriptors and profile table."""
    writes = []
    for gid in range(NUM_GROUPS):
        base = regs["REG_GROUP_BASE"] + slot * regs["GROUP_SLOT_STRIDE"] + gid * regs["GROUP_STRIDE"]
        d = built["descriptors"].get(gid)
        if d is None:
            writes += [(base + regs["GD_CLASS_MAP_LO"], empty_map & 0xFFFF_FFFF),
                       (base + regs["GD_CLASS_MAP_HI"], empty_map >> 32)]
            continue
        writes += [(base + regs["GD_TBL_BASE_LO"], d["table_base"] & 0xFFFF_FFFF),
                   (base + regs["GD_TBL_BASE_HI"], d["table_base"] >> 32),
                   (base + regs["GD_TBL_CFG"], d["state_bits"] | d["row_shift"] << 8),
                   (base + regs["GD_START_STATE"], d["start_state"]),
                   (base + regs["GD_CLASS_MAP_LO"], d["class_map"] & 0xFFFF_FFFF),
                   (base + regs["GD_CLASS_MAP_HI"], d["class_map"] >> 32),
                   (base + regs["GD_MATCH_BASE_LO"], d["match_base"] & 0xFFFF_FFFF),
                   (base + regs["GD_MATCH_BASE_HI"], d["match_base"] >> 32)]

        # Name the resting state as the hot state where the descriptor has that word
        hot_offset = regs.get("GD_HOT_STATE", HOT_STATE_OFFSET)
        if "hot_state" in d and hot_offset + 4 <= regs["GROUP_STRIDE"]:
            writes.append((base + hot_offset, d["hot_state"] | HOT_STATE_VALID))
            log(f"slot {slot} group {gid}: hot state {d['hot_state']}")
    for svc in range(NUM_PROFILES):
        groups = built["profiles"].get(str(svc), [])
        if len(groups) > 4 or any(g not in built["descriptors"] for g in groups):
            raise BuildError(f"profile {svc} of slot {slot} names more than four or unknown groups")
        value = len(groups) << 16
        for index, gid in enumerate(groups):
            value |= gid << (4 * index)
        writes.append((regs["REG_PROFILE_BASE"] + slot * regs["PROFILE_SLOT_STRIDE"] + 4 * svc, value))
    return writes


def write_lines(path, lines):
    with open(path, "w") as out:
        for line in lines:
            out.write(line + "\n")


# ---------------------------------------------------------------------------
# Case writer

def write_case(case_path, out_dir):
    """Output files, numbers in hex unless said otherwise:
    mem.txt          LINEADDR DATA (128 digits, byte 0 of the line last)
    regs.txt         ADDR VALUE, register writes for slot 0 before its COMMIT
    regs_slot1.txt   ADDR VALUE, the same for slot 1 (empty without a second rule set)
    commit.txt       N SLOT, COMMIT of SLOT once the first N segments are through (empty without one)
    traffic.txt      FLOW_ID SVC FLOW_START FLOW_END LEN HEXBYTES|- [M], M marks a malformed segment
    errors.txt       LO_LINE HI_LINE, table lines whose reads return an AXI error
    expect_re.txt    FLOW_ID GROUP RULE_ID FLOW_END_OFFSET, decimal
    expect_seg.txt   SLOT EPOCH RESCAN, decimal, one line per segment of traffic.txt
    expect_states.txt  FLOW_ID GIDX STATE, decimal, saved states of the flows left open
    plants.txt       SVC HEXBYTES, strings that match a rule of the service class's groups, for
                     traffic made by the testbench
    plant_rules.txt  S INDEX MASK, a byte set as a 256-bit mask with byte 0 in bit 0, and
                     R SVC RULE INDEX..., the byte sets of one string of a rule of the service
                     class's groups (rules with alternatives or repeats have several such lines)
    openers.txt      SVC HEXBYTES, the first bytes of the case's flows of that service class
    groups.txt       SLOT GROUP STATES CLASSES RULES, decimal, one line per group built
    """
    with open(case_path) as f:
        case = json.load(f)
    name = os.path.splitext(os.path.basename(case_path))[0]
    if "profile_all" in case:
        case["profiles"] = {str(svc): case["profile_all"] for svc in range(NUM_PROFILES)}
    rng = random.Random(case.get("seed", 1))
    os.makedirs(out_dir, exist_ok=True)
    log(f"case {name}: building")

    # Build and place every group of both slots
    image = Image()
    slots = [build_slot(image, case, 0)]
    if "slot1" in case:
        slots.append(build_slot(image, case["slot1"], 1))
    empty_map = image.allocate(256, 64)
    image.write(empty_map, bytes(256))

    # Inject table faults
    errors = []
    for fault in case.get("faults", []):
        built = slots[fault.get("slot", 0)]
        d = built["descriptors"][fault["group"]]
        row = d["table_base"] + (fault.get("state", 0) << (d["row_shift"] + 2))
        if fault["kind"] == "table_read":
            errors.append((row >> 6, row >> 6))
        elif fault["kind"] == "table_error":
            entry = row + 4 * built["dfas"][fault["group"]].class_map[fault["byte"]]
            image.write32(entry, 1 << d["state_bits"])
        elif fault["kind"] == "class_error":
            bad_class = fault.get("class", 1 << d["row_shift"])
            if bad_class < 1 << d["row_shift"] or bad_class >= MAX_CLASSES:
                raise BuildError(f"class {bad_class} is not above the row size of group {fault['group']}")
            image.write(d["class_map"] + fault["byte"], bytes([bad_class]))
        elif fault["kind"] == "match_read":
            errors.append((d["match_base"] >> 6, (d["match_base"] + 4 * d["states"] - 1) >> 6))
        else:
            raise BuildError(f"unknown fault {fault['kind']}")
        log(f"fault {fault}")
    image.dump(os.path.join(out_dir, "mem.txt"))
    write_lines(os.path.join(out_dir, "groups.txt"),
                [f"{slot} {gid} {dfa.num_states} {dfa.num_classes} {len(dfa.rules)}"
                 for slot, built in enumerate(slots) for gid, dfa in sorted(built["dfas"].items())])
    write_lines(os.path.join(out_dir, "errors.txt"), [f"{low:x} {high:x}" for low, high in errors])

    # Program the slots
    regs = register_map()
    ctx_flows = case.get("ctx_flows", 12)
    writes = slot_writes(regs, 0, slots[0], empty_map)
    writes += [(regs["REG_BYTE_LIMIT"], case.get("byte_limit", 0x0010_0000)),
               (regs["REG_CTX_BASE_LO"], CTX_BASE & 0xFFFF_FFFF), (regs["REG_CTX_BASE_HI"], CTX_BASE >> 32),
               (regs["REG_CTX_FLOWS"], ctx_flows)]
    write_lines(os.path.join(out_dir, "regs.txt"), [f"{a:04x} {v:08x}" for a, v in writes])
    writes = slot_writes(regs, 1, slots[1], empty_map) if len(slots) > 1 else []
    write_lines(os.path.join(out_dir, "regs_slot1.txt"), [f"{a:04x} {v:08x}" for a, v in writes])
    commits = [f"{case['commit_after']:x} 1"] if len(slots) > 1 else []
    write_lines(os.path.join(out_dir, "commit.txt"), commits)

    # Generate traffic, planting strings of both rule sets
    nodes = {}
    for built in slots:
        for gid, items in built["nodes"].items():
            nodes.setdefault(gid, []).extend(items)
    traffic = make_traffic(case, rng, nodes, [built["profiles"] for built in slots])
    lines = []
    for segment in traffic:
        if segment["flow"] >= 1 << ctx_flows:
            raise BuildError(f"flow {segment['flow']} is beyond the context array")
        data = segment["data"].hex() or "-"
        extra = " M" if segment["malformed"] else ""
        lines.append(f"{segment['flow']:x} {segment['svc']:x} {segment['start']:x} {segment['end']:x} "
                     f"{len(segment['data']):x} {data}{extra}")
    write_lines(os.path.join(out_dir, "traffic.txt"), lines)
    total = sum(len(segment["data"]) for segment in traffic)
    log(f"traffic: {len(traffic)} segments, {total} bytes")

    # Find expected matches, verdict fields and open states
    matches, verdicts, open_runs = expected_matches(case, traffic, slots)
    write_lines(os.path.join(out_dir, "expect_re.txt"), [f"{f} {g} {r} {e}" for f, g, r, e in sorted(matches)])
    write_lines(os.path.join(out_dir, "expect_seg.txt"), [f"{s} {e} {r}" for s, e, r in verdicts])
    states = []
    for run in open_runs:
        for gidx, gid in enumerate(run["groups"]):
            _, state = slots[run["slot"]]["dfas"][gid].scan(bytes(run["stream"]))
            states.append(f"{run['flow']} {gidx} {state}")
    write_lines(os.path.join(out_dir, "expect_states.txt"), states)

    # Write match strings per service class for the testbench's own traffic
    plants = []
    for svc, groups in sorted(slots[0]["profiles"].items(), key=lambda item: int(item[0])):
        items = [node for gid in groups for node in slots[0]["nodes"][gid]]
        count = 0
        for _ in range(case.get("plants_per_svc", 64) * 4):
            if count == case.get("plants_per_svc", 64) or not items:
                break
            text = generate(rng.choice(items), rng)
            if 0 < len(text) <= 512:
                plants.append(f"{int(svc):x} {text.hex()}")
                count += 1
    write_lines(os.path.join(out_dir, "plants.txt"), plants)
    rule_lines = plant_rule_lines(slots[0]["profiles"], slots[0]["nodes"], case.get("seed", 1) + 1)
    write_lines(os.path.join(out_dir, "plant_rules.txt"), rule_lines)
    log(f"plant rules: {sum(line.startswith('R') for line in rule_lines)} shapes, "
        f"{sum(line.startswith('S') for line in rule_lines)} byte sets")
    openers = {spec.get("svc", 0): spec["first_bytes"] for spec in case.get("flows", []) if "first_bytes" in spec}
    write_lines(os.path.join(out_dir, "openers.txt"), [f"{svc:x} {text}" for svc, text in sorted(openers.items())])
    log(f"expected: {len(matches)} matches, {len(states)} open group states")


# ---------------------------------------------------------------------------
# Self-test

SELFTEST_GROUPS = [
    [(1, "abc"), (2, "bc"), (3, "a[0-9]+z"), (4, "x(yz|w)*q")],
    [(10, "he(l|ll)o"), (11, "[^a-z]x?y"), (12, "\\x00\\xff"), (13, "a.b"), (14, "(ab)+")],
    [(20, "a|b|c"), (21, "[abc]"), (22, "\\.\\*\\[\\]"), (23, "[a-c][b-d]?"), (24, "\\d\\w\\s")],
    [(30, "(a|b)*abb"), (31, "a*"), (32, "[-a]b"), (33, "q(x|)r"), (34, "[]a]+")],
]


def walk_image(image, layout, data):
    """Accepts found by reading entries and match records from the image."""
    events = []
    state = layout["start_state"]
    for position, value in enumerate(data):
        cls = image.lines.get((layout["class_map"] + value) >> 6, bytes(64))[(layout["class_map"] + value) & 63] & 0x3F
        entry = image.read32(layout["table_base"] | state << (layout["row_shift"] + 2) | cls << 2)
        state = entry & 0xFF_FFFF
        if not entry >> 24 & 1:
            continue
        record = image.read32(layout["match_base"] + 4 * state)
        if entry >> 25 & 1:
            offset = layout["match_base"] + (record & 0xFF_FFFF)
            rules = [image.read32(offset + 2 * i) & 0xFFFF for i in range(record >> 24)]
        else:
            rules = [record & 0xFFFF]
        events.append((position + 1, rules))
    return events


def selftest(count, seed):
    rng = random.Random(seed)
    failures = 0
    for index, rules in enumerate(SELFTEST_GROUPS):
        dfa = Dfa(rules)
        nodes = [parse_regex(text) for _, text in rules]
        matchers = [(rule_id, RuleMatcher(text), text) for rule_id, text in rules]
        alphabet = bytes(sorted(set(b"abcdxyzqwhelo0129.*[]-\x00\xff \t") | {rng.getrandbits(8) for _ in range(4)}))
        log(f"selftest group {index}: {dfa.num_states} states, {dfa.num_classes} classes")
        for trial in range(count):
            parts = [bytes(rng.choice(alphabet) for _ in range(rng.randint(0, 8)))]
            for _ in range(rng.randint(0, 3)):
                parts.append(generate(rng.choice(nodes), rng))
                parts.append(bytes(rng.choice(alphabet) for _ in range(rng.randint(0, 6))))
            data = b"".join(parts)

            # Check the DFA, the reversed re and brute force against each other
            events, _ = dfa.scan(data)
            from_dfa = sorted((end, rule) for end, rules_hit in events for rule in rules_hit)
            from_re = sorted((end, rule_id) for rule_id, matcher, _ in matchers for end in matcher.ends(data))
            from_brute = sorted((end, rule_id) for rule_id, _, text in matchers for end in brute_ends(text, data))
            if not from_dfa == from_re == from_brute:
                failures += 1
                if failures <= 5:
                    log(f"MISMATCH group {index} data {data!r}: dfa {from_dfa} re {from_re} brute {from_brute}")

            # Check that a split stream gives the same accepts
            cut = rng.randint(0, len(data))
            first, state = dfa.scan(data[:cut])
            second, _ = dfa.scan(data[cut:], state)
            joined = sorted((end, rule) for end, rules_hit in first for rule in rules_hit)
            joined += sorted((end + cut, rule) for end, rules_hit in second for rule in rules_hit)
            if sorted(joined) != from_dfa:
                failures += 1
                log(f"MISMATCH split group {index} at {cut} data {data!r}")

    # Check a small group of content rules on printable text with their strings planted
    rules = content_rules({"count": 40, "seed": seed, "first_id": 100, "class_pct": 30, "gap_pct": 30})
    dfa = Dfa(rules)
    nodes = [parse_regex(text) for _, text in rules]
    matchers = [(rule_id, RuleMatcher(text)) for rule_id, text in rules]
    printable = bytes(range(0x20, 0x7F))
    log(f"selftest content rules: {dfa.num_states} states, {dfa.num_classes} classes")
    for trial in range(count):
        parts = [bytes(rng.choice(printable) for _ in range(rng.randint(0, 40)))]
        for _ in range(rng.randint(0, 2)):
            parts.append(generate(rng.choice(nodes), rng))
            parts.append(bytes(rng.choice(printable) for _ in range(rng.randint(0, 20))))
        data = b"".join(parts)
        events, _ = dfa.scan(data)
        from_dfa = sorted((end, rule) for end, rules_hit in events for rule in rules_hit)
        from_re = sorted((end, rule_id) for rule_id, matcher in matchers for end in matcher.ends(data))
        if from_dfa != from_re:
            failures += 1
            if failures <= 5:
                log(f"MISMATCH content rules data {data!r}: dfa {from_dfa} re {from_re}")

    # Check even-length rules numbered in trie order, with match lists, against re and the DRAM walk
    rules = even_rules({"trie_nodes": 600, "seed": seed, "first_id": 200, "class_pct": 30, "gap_pct": 30})
    dfa = Dfa(rules)
    dfa.renumber(dfa.trie_order(rules))
    nodes = [parse_regex(text) for _, text in rules]
    matchers = [(rule_id, RuleMatcher(text)) for rule_id, text in rules]
    image = Image()
    layout = layout_group(image, dfa, 50, seed)
    _, first_end = dfa.scan(bytes((mask & -mask).bit_length() - 1 for mask in fixed_masks(nodes[0])))
    if dfa.trie_order(rules)[:3] != [0, 1, 2] or first_end != len(fixed_masks(nodes[0])):
        failures += 1
        log("MISMATCH trie numbering of the first rule")
    log(f"selftest even rules: {len(rules)} rules, {dfa.num_states} states, {dfa.num_classes} classes")
    for trial in range(count):
        parts = [bytes(rng.getrandbits(8) for _ in range(rng.randint(0, 40)))]
        for _ in range(rng.randint(0, 2)):
            parts.append(generate(rng.choice(nodes), rng))
            parts.append(bytes(rng.getrandbits(8) for _ in range(rng.randint(0, 20))))
        data = b"".join(parts)
        events, _ = dfa.scan(data)
        from_dfa = sorted((end, rule) for end, rules_hit in events for rule in rules_hit)
        from_re = sorted((end, rule_id) for rule_id, matcher in matchers for end in matcher.ends(data))
        if from_dfa != from_re or walk_image(image, layout, data) != [(end, list(hit)) for end, hit in events]:
            failures += 1
            if failures <= 5:
                log(f"MISMATCH even rules data {data!r}: dfa {from_dfa} re {from_re}")

    # Walk the DRAM image as the block does and compare with the DFA
    image = Image()
    for index, rules in enumerate(SELFTEST_GROUPS):
        dfa = Dfa(rules)
        layout = layout_group(image, dfa)
        if layout["table_base"] % (1 << (layout["state_bits"] + layout["row_shift"] + 2)):
            failures += 1
            log(f"MISMATCH group {index} table base not aligned")
        data = bytes(rng.getrandbits(8) for _ in range(200)) + b"abcabbxyzqhelloab.*[]a0z"
        events, _ = dfa.scan(data)
        if walk_image(image, layout, data) != [(end, list(rules_hit)) for end, rules_hit in events]:
            failures += 1
            log(f"MISMATCH group {index} walk of the DRAM image")

    # Check the class limit
    try:
        Dfa([(1, "".join(f"\\x{value:02x}" for value in range(0, 140, 2)))])
        failures += 1
        log("MISMATCH 70 classes were accepted")
    except BuildError:
        pass
    if failures:
        log(f"selftest FAILED: {failures} mismatches")
        return 1
    log(f"selftest passed: {len(SELFTEST_GROUPS)} groups, one of content rules and one of even rules, {count} strings each")
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("case", nargs="?", help="case file (JSON)")
    parser.add_argument("out", nargs="?", help="output folder")
    parser.add_argument("--selftest", action="store_true", help="check the DFA against re")
    parser.add_argument("--count", type=int, default=300, help="random strings per self-test group")
    parser.add_argument("--seed", type=int, default=1)
    options = parser.parse_args()
    if options.selftest:
        return selftest(options.count, options.seed)
    if not options.case or not options.out:
        parser.error("give CASE.json and OUTDIR, or --selftest")
    try:
        write_case(options.case, options.out)
    except (BuildError, KeyError, ValueError, OSError) as error:
        log(f"error: {error}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())

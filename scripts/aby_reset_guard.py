#!/usr/bin/env python3
"""Fail when an assertion that looks back across a clock edge can look into a reset edge."""
import argparse
import os
import re
import sys

# A sampled-value function compares with the edge before the one it is evaluated at. Inside a
# concurrent property that edge is harmless when it is still part of the attempt (a |=> $stable(b)),
# because an attempt is disabled if rst_n is low at any of its edges. Only a look-back that reaches
# before the attempt's first edge needs the registered reset copy rst_q in its disable clause.
LOOK_BACK = re.compile(r"\$(past|rose|fell|stable|changed)(_gclk)?\b")
SCOPE = re.compile(r"\b(module|interface|program)\b.*?\bend\1\b", re.S)
CONCURRENT = re.compile(r"\b(assert|assume)\s+property\s*\(")
IMMEDIATE = re.compile(r"\bassert\b(?!\s+property)(\s*(#\s*0|final))?\s*")
TOKEN = re.compile(
    r"\$\w+\s*\(|##\s*(\[[^\]]*\]|\d+|\w+)|\|->|\|=>|#-#|#=#|\(|\)|"
    r"\b(or|and|intersect|within|throughout|iff|implies|until|s_until|until_with|s_until_with|else)\b"
)
REPETITION = re.compile(r"\[\s*(\*|=|->|\+)")
REGISTER = re.compile(
    r"always_ff\s*@\s*\(\s*posedge\s+clk\s*\)\s*"
    r"(begin(\s*:\s*\w+)?\s*rst_q\s*<=\s*rst_n\s*;\s*end|rst_q\s*<=\s*rst_n\s*;)"
)
RST_Q_WRITE = re.compile(
    r"\brst_q\s*(\[[^\]]*\]\s*)*(<=|=(?!=))|\.rst_q\s*\(|\b(input|output|inout)\b[^;(),]*?\b(?P<port>rst_q)\b"
)
KEYWORDS = {"begin", "end", "if", "else", "case", "casez", "casex", "endcase", "fork", "join", "do"}


class Unparsed(Exception):
    pass


def blank(text):
    """Comments become spaces and string contents spaces, so offsets and line numbers still hold."""
    def spaces(match):
        found = match.group(0)
        if found.startswith('"'):
            return '"' + re.sub(r"[^\n]", " ", found[1:-1]) + '"'
        return re.sub(r"[^\n]", " ", found)

    return re.sub(r'//[^\n]*|/\*.*?\*/|"(?:\\.|[^"\\\n])*"', spaces, text, flags=re.S)


def closing(text, start):
    """Index of the bracket that closes the one at start."""
    pairs = {"(": ")", "[": "]", "{": "}"}
    stack = []
    for index in range(start, len(text)):
        char = text[index]
        if char in pairs:
            stack.append(pairs[char])
        elif char in ")]}":
            if not stack or stack.pop() != char:
                break
            if not stack:
                return index
    raise Unparsed("unbalanced brackets")


def split_top(text, separator):
    parts, depth, last = [], 0, 0
    for index, char in enumerate(text):
        depth += char in "([{"
        depth -= char in ")]}"
        if depth == 0 and text.startswith(separator, index):
            parts.append(text[last:index])
            last = index + len(separator)
    return parts + [text[last:]]


def strip_parens(text):
    text = text.strip()
    while text.startswith("(") and closing(text, 0) == len(text) - 1:
        text = text[1:-1].strip()
    return text


def terms(text, separator):
    return {re.sub(r"\s+", "", strip_parens(term)) for term in split_top(strip_parens(text), separator)}


def reach(text, offset, count_delays):
    """Edges before the attempt's first edge that the look-back calls in text read, at most."""
    deepest, group, index = 0, [offset], 0
    while True:
        match = TOKEN.search(text, index)
        if not match:
            return deepest
        token, index = match.group(0), match.end()
        if token.startswith("$"):
            open_at = match.end() - 1
            close_at = closing(text, open_at)
            group.append(offset)
            call = LOOK_BACK.match(token)
            if call:
                if call.group(2):
                    raise Unparsed(f"{call.group(0)} is not analysed")
                arguments = split_top(text[open_at + 1:close_at], ",")
                depth = 1
                if call.group(1) == "past" and len(arguments) > 1 and arguments[1].strip():
                    if not arguments[1].strip().isdigit():
                        raise Unparsed("$past depth is not a number")
                    depth = int(arguments[1])
                if len(arguments) > (3 if call.group(1) == "past" else 1):
                    raise Unparsed(f"{call.group(0)} with a clocking argument")
                # The reset input itself is safe to read at a reset edge (!rst_n && $past(!rst_n))
                if re.sub(r"[\s()!~]", "", arguments[0]) != "rst_n":
                    deepest = max(deepest, depth - offset, reach(arguments[0], offset - depth, count_delays))
                index = close_at
        elif token == "(":
            group.append(offset)
        elif token == ")":
            if len(group) < 2:
                raise Unparsed("unbalanced parentheses")
            offset = group.pop()
        elif token in ("|=>", "#=#"):
            offset += count_delays
        elif token.startswith("##") and count_delays:
            delay = re.match(r"##\s*\[?\s*(\d+)", token)
            offset += int(delay.group(1)) if delay else 0
        elif match.group(2):
            offset = group[-1]


def concurrent(scope, open_at):
    """Disable clause and the edges reached before the attempt, for the property opening at open_at."""
    text = scope[open_at + 1:closing(scope, open_at)]
    if "`" in text:
        raise Unparsed("macro in the property")
    clock = re.match(r"\s*@\s*\(", text)
    if clock:
        text = text[closing(text, clock.end() - 1) + 1:]
    disable = re.match(r"\s*disable\s+iff\s*\(", text)
    clause = None
    if disable:
        close_at = closing(text, disable.end() - 1)
        clause = text[disable.end():close_at]
        text = text[close_at + 1:]
    if re.search(r"@|\bdisable\b", text):
        raise Unparsed("second clock or disable clause")
    count_delays = 0 if REPETITION.search(text) else 1
    return clause, reach(text, 0, count_delays)


def word_at(text, index):
    match = re.compile(r"\s*([A-Za-z_]\w*|\S)").match(text, index)
    if not match:
        raise Unparsed("block ends early")
    return match.group(1), match.end()


def skip_to(text, index, stop):
    """Index of the next stop character outside brackets."""
    while index < len(text) and (text[index] != stop or text.startswith("::", index)):
        if text.startswith("::", index):
            index += 2
        else:
            index = closing(text, index) + 1 if text[index] in "([{" else index + 1
    if index >= len(text):
        raise Unparsed("block ends early")
    return index


def statement(text, index, conditions, found):
    """Parse one procedural statement and note the branch conditions around each immediate assert."""
    word, after = word_at(text, index)
    if word in ("unique", "unique0", "priority"):
        word, after = word_at(text, after)
    colon, past_colon = word_at(text, after)
    if re.match(r"\w", word) and word not in KEYWORDS and colon == ":" and text[past_colon:past_colon + 1] != ":":
        word, after = word_at(text, past_colon)

    if word == ";":
        return after

    if word == "begin":
        if word_at(text, after)[0] == ":":
            after = word_at(text, word_at(text, after)[1])[1]
        while word_at(text, after)[0] != "end":
            after = statement(text, after, conditions, found)
        after = word_at(text, after)[1]
        if word_at(text, after)[0] == ":":
            after = word_at(text, word_at(text, after)[1])[1]
        return after

    if word == "assert":
        found.append((after - len(word), conditions))
        deferred = re.compile(r"\s*(#\s*0|final)").match(text, after)
        after = deferred.end() if deferred else after

    if word in ("if", "for", "foreach", "while", "repeat", "assert", "case", "casez", "casex"):
        if word_at(text, after)[0] != "(":
            raise Unparsed(f"no condition after {word}")
        open_at = text.index("(", after)
        close_at = closing(text, open_at)
        condition = text[open_at + 1:close_at]
        after = close_at + 1

        if word.startswith("case"):
            while word_at(text, after)[0] != "endcase":
                after = statement(text, skip_to(text, after, ":") + 1, conditions, found)
            return word_at(text, after)[1]

        next_word, next_index = word_at(text, after)
        if word == "assert" and next_word == ";":
            return next_index
        if word != "assert" or next_word != "else":
            inner = conditions + [(condition, True)] if word == "if" else conditions
            after = statement(text, after, inner, found)
        next_word, next_index = word_at(text, after)
        if word in ("if", "assert") and next_word == "else":
            inner = conditions + [(condition, False)] if word == "if" else conditions
            after = statement(text, next_index, inner, found)
        return after

    end = skip_to(text, index, ";")
    if KEYWORDS & set(re.findall(r"\w+", text[index:end])):
        raise Unparsed("statement not understood")
    return end + 1


def rst_q_high(conditions):
    """True when the enclosing branches hold only while rst_q is high."""
    for condition, taken in conditions:
        if taken and "rst_q" in terms(condition, "&&"):
            return True
        if not taken and "!rst_q" in terms(condition, "||"):
            return True
    return False


def check_scope(path, text, scope_start, scope):
    failures = []
    assertions = []
    guarded_needed = []

    def line(offset):
        return text.count("\n", 0, scope_start + offset) + 1

    for match in re.finditer(r"\b(endproperty|endsequence|let)\b|\bdefault\s+disable\b", scope):
        failures.append((line(match.start()), "unparsed", f"{match.group(0)} is not analysed"))

    for match in CONCURRENT.finditer(scope):
        try:
            assertions.append((match.start(), closing(scope, match.end() - 1) + 1))
        except Unparsed:
            assertions.append((match.start(), len(scope)))
        try:
            clause, edges = concurrent(scope, match.end() - 1)
        except Unparsed as error:
            failures.append((line(match.start()), "unparsed", str(error)))
            continue
        if edges > 1:
            failures.append((line(match.start()), "depth", f"looks back {edges} edges before the attempt"))
        elif edges == 1:
            guarded_needed.append(match.start())
            if clause is None or not {"!rst_n", "!rst_q"} <= terms(clause, "||"):
                shown = f"disable iff ({' '.join(clause.split())})" if clause is not None else "no disable iff"
                failures.append((line(match.start()), "unguarded", f"looks back before its attempt, {shown}"))

    for match in IMMEDIATE.finditer(scope):
        open_at = match.end()
        if scope[open_at:open_at + 1] != "(":
            failures.append((line(match.start()), "unparsed", "assert without a condition"))
            continue
        try:
            close_at = closing(scope, open_at)
            assertions.append((match.start(), close_at + 1))
            edges = reach(scope[open_at + 1:close_at], 0, 0)
            if edges <= 0:
                continue
            if edges > 1:
                failures.append((line(match.start()), "depth", f"looks back {edges} edges"))
                continue
            guarded_needed.append(match.start())
            blocks = list(re.finditer(r"\balways_ff\b", scope[:match.start()]))
            if not blocks:
                raise Unparsed("look-back in an immediate assertion outside always_ff")
            block = blocks[-1]
            clock = re.compile(r"\s*@\s*\(\s*posedge\s+clk\s*\)").match(scope, block.end())
            if not clock:
                raise Unparsed("immediate assertion in a block not clocked by posedge clk")
            found = []
            statement(scope, clock.end(), [], found)
            conditions = [item for at, item in found if at == match.start()]
            if not conditions:
                raise Unparsed("look-back in an immediate assertion outside always_ff")
            if not rst_q_high(conditions[0]):
                failures.append((line(match.start()), "unguarded", "look-back in a branch not limited to rst_q high"))
        except Unparsed as error:
            failures.append((line(match.start()), "unparsed", str(error)))

    for match in LOOK_BACK.finditer(scope):
        if not any(start <= match.start() < end for start, end in assertions):
            failures.append((line(match.start()), "unparsed", f"{match.group(0)} outside an assertion"))

    if guarded_needed or re.search(r"\brst_q\b", scope):
        registers = list(REGISTER.finditer(scope))
        writes = list(RST_Q_WRITE.finditer(scope))
        if len(registers) != 1:
            failures.append((line(0), "register", "no single always_ff @(posedge clk) rst_q <= rst_n"))
        for write in writes:
            at = write.start("port") if write.group("port") else write.start()
            if not any(register.start() <= at < register.end() for register in registers):
                failures.append((line(at), "register", "rst_q assigned other than from rst_n"))

    return [(path, number, kind, message) for number, kind, message in failures], len(assertions), len(guarded_needed)


def check_file(path):
    with open(path, encoding="utf-8") as handle:
        text = blank(handle.read())
    failures, count, guarded = [], 0, 0
    covered = []
    for scope in SCOPE.finditer(text):
        found, scope_count, scope_guarded = check_scope(path, text, scope.start(), scope.group(0))
        failures += found
        count += scope_count
        guarded += scope_guarded
        covered.append((scope.start(), scope.end()))
    for match in list(CONCURRENT.finditer(text)) + list(IMMEDIATE.finditer(text)) + list(LOOK_BACK.finditer(text)):
        if not any(start <= match.start() < end for start, end in covered):
            failures.append((path, text.count("\n", 0, match.start()) + 1, "unparsed", "outside a module"))
    return failures, count, guarded


def read_list(path):
    files = []
    with open(path, encoding="utf-8") as handle:
        for entry in handle.read().split():
            if entry.startswith(("-", "+")):
                raise SystemExit(f"FAIL reset guard: {path} option {entry} not supported")
            files.append(entry)
    return files


def self_test(folder):
    """Every fixture's findings must be exactly the lines it marks with // expect <kind>."""
    fixtures = sorted(os.path.join(folder, name) for name in os.listdir(folder) if name.endswith(".sv"))
    mismatches, expected_total = 0, 0
    for path in fixtures:
        with open(path, encoding="utf-8") as handle:
            expected = {(number, kind) for number, row in enumerate(handle, 1)
                        for kind in re.findall(r"//\s*expect\s+(\w+)", row)}
        expected_total += len(expected)
        failures, _, _ = check_file(path)
        got = {(number, kind) for _, number, kind, _ in failures}
        for number, kind in sorted(expected ^ got):
            verdict = "missed" if (number, kind) in expected else "unexpected"
            print(f"{path}:{number}: {verdict} {kind}")
            mismatches += 1
    if not fixtures or expected_total == 0:
        print(f"FAIL reset guard self-test: no fixtures with expected findings in {folder}")
        return 1
    if mismatches:
        print(f"FAIL reset guard self-test: {mismatches} mismatches over {len(fixtures)} fixtures")
        return 1
    print(f"PASS reset guard self-test: {len(fixtures)} fixtures, {expected_total} expected findings")
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("-f", dest="lists", action="append", default=[], help="file list")
    parser.add_argument("--self-test", metavar="FOLDER")
    parser.add_argument("files", nargs="*")
    options = parser.parse_args()
    if options.self_test:
        return self_test(options.self_test)

    files = [name for listed in options.lists for name in read_list(listed)] + options.files
    if not files:
        print("FAIL reset guard: no files")
        return 1
    failures, count, guarded = [], 0, 0
    for path in files:
        try:
            found, file_count, file_guarded = check_file(path)
        except (OSError, Unparsed) as error:
            found, file_count, file_guarded = [(path, 0, "unparsed", str(error))], 0, 0
        failures += found
        count += file_count
        guarded += file_guarded
    for path, number, kind, message in failures:
        print(f"{path}:{number}: {kind}: {message}")
    summary = f"{len(files)} files, {count} assertions, {guarded} reaching before their attempt"
    if failures:
        print(f"FAIL reset guard: {len(failures)} findings ({summary})")
        return 1
    print(f"PASS reset guard: {summary}")
    return 0


if __name__ == "__main__":
    sys.exit(main())

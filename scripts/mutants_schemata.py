#!/usr/bin/env python3
"""Mutant schemata copy of rtl/."""
import os
import re
import shutil
import sys

SWITCH = "atw_mutant"
DECLARATION = ("    integer {0};\n"
               "    initial if (!$value$plusargs(\"MUTANT=%d\", {0})) {0} = 0;\n").format(SWITCH)

CONTINUE_END = ("&&", "||", "|", "&", "^", "+", "-", "*", "?", "=", "(", "{", "[", ",", "<", ">")
CONTINUE_START = ("&&", "||", "|", "&", "^", "+", "-", "*", "?", ":", ")", "}", "]", "<", ">",
                  "=", ",")
OPENERS = {"(": ")", "[": "]", "{": "}"}


class PlacementError(Exception):
    pass


def squeeze(text):
    return re.sub(r"\s+", "", text)


def code(line):
    return line.split("//", 1)[0].rstrip()


def mask_comments(text):
    return re.sub(r"//[^\n]*", lambda match: " " * len(match.group(0)), text)


def find_line(lines, number, old):
    found = [index for index, text in enumerate(lines) if squeeze(text) == squeeze(old)]
    if not found:
        return None
    return min(found, key=lambda index: abs(index + 1 - number))


def locate(rtl, path, number, old):
    """Find the row's line by text: in its own file, else in one file of the same family."""
    name = os.path.basename(path)
    if os.path.exists(os.path.join(rtl, name)):
        with open(os.path.join(rtl, name)) as handle:
            index = find_line(handle.readlines(), number, old)
        if index is not None:
            return name, index

    # Search the files that share the unit's first word, for a split module
    family = "_".join(name.split("_")[:2]).removesuffix(".v")
    hits = []
    for other in sorted(os.listdir(rtl)):
        if other == name or not other.startswith(family) or not other.endswith(".v"):
            continue
        with open(os.path.join(rtl, other)) as handle:
            index = find_line(handle.readlines(), number, old)
        if index is not None:
            hits.append((other, index))
    if len(hits) == 1:
        return hits[0]
    if hits:
        raise PlacementError("line found in several files: " + " ".join(hit[0] for hit in hits))
    raise PlacementError("line gone")


def change_span(line, old, new):
    """Return the start and end column of the changed text in the line and the new text."""
    old_squeezed, new_squeezed = squeeze(old), squeeze(new)
    if squeeze(line) != old_squeezed:
        raise PlacementError("line text differs from the row")
    prefix = 0
    while (prefix < min(len(old_squeezed), len(new_squeezed))
           and old_squeezed[prefix] == new_squeezed[prefix]):
        prefix += 1
    suffix = 0
    while (suffix < min(len(old_squeezed), len(new_squeezed)) - prefix
           and old_squeezed[-1 - suffix] == new_squeezed[-1 - suffix]):
        suffix += 1
    if prefix == len(old_squeezed) and prefix == len(new_squeezed):
        raise PlacementError("old and new text are equal")
    columns = [column for column, char in enumerate(line) if not char.isspace()]
    inserted = new_squeezed[prefix:len(new_squeezed) - suffix]

    # Insert next to the preceding character, so "<" and "=" stay one operator
    if prefix == len(old_squeezed) - suffix:
        start = columns[prefix - 1] + 1 if prefix else columns[0]
        return start, start, inserted
    return columns[prefix], columns[len(old_squeezed) - suffix - 1] + 1, inserted


def statement_span(lines, index):
    """Return the first and last line of the statement around a line."""
    first = index
    while first > 0:
        above = code(lines[first - 1]).strip()
        here = code(lines[first]).strip()
        if above.endswith((";", "begin", "end")) or not above:
            break
        if above.endswith(CONTINUE_END) or here.startswith(CONTINUE_START):
            first -= 1
        else:
            break
    last = index
    while last + 1 < len(lines) and not code(lines[last]).strip().endswith((";", "begin", "end")):
        last += 1
    return first, last


def pairs(text):
    stack, found = [], []
    for position, char in enumerate(text):
        if char in OPENERS:
            stack.append((position, char))
        elif char in ")]}":
            if not stack or OPENERS[stack[-1][1]] != char:
                raise PlacementError("unbalanced statement")
            opened, kind = stack.pop()
            found.append((opened, position, kind))
    if stack:
        raise PlacementError("unbalanced statement")
    return found


def top_level(text, chars):
    """Positions of chars in text outside any bracket."""
    depth, hits = 0, []
    for position, char in enumerate(text):
        if char in OPENERS:
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif depth == 0 and char in chars:
            hits.append(position)
    return hits


def previous_char(text, position):
    stripped = text[:position].rstrip()
    return stripped[-1:] if stripped else ""


def next_char(text, position):
    stripped = text[position + 1:].lstrip()
    return stripped[:1]


def wrappable(masked, opened, closed, kind):
    inner = masked[opened + 1:closed]
    if kind == "(":
        return (not top_level(inner, ",;") and next_char(masked, closed) != "{"
                and previous_char(masked, opened) not in ("#", "@"))
    # Leave a macro index to the enclosing group, the macro may be a range
    if kind == "[":
        return not top_level(inner, ":") and "`" not in inner

    # Leave replications to the enclosing concatenation, their count may be zero
    before = previous_char(masked, opened)
    if before.isalnum() or before in "_)`'":
        return False
    return not (re.match(r"[^,{}]+\{", inner.strip()) and not top_level(inner, ","))


def assignment(masked):
    """Position and length of the assignment operator outside any bracket."""
    depth = 0
    for position, char in enumerate(masked):
        if char in OPENERS:
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif depth == 0 and char == "=":
            before = masked[position - 1] if position else ""
            after = masked[position + 1:position + 2]
            if after == "=":
                return None
            if before == "<":
                return position - 1, 2
            if before in "=!>":
                return None
            return position, 1
    return None


def place(text, start, end, inserted, ident):
    """Wrap the smallest balanced part of a statement that holds the change.

    Return the new text, the kind of part and where the part was in the old text.
    """
    masked = mask_comments(text)
    mutated = text[:start] + inserted + text[end:]
    delta = len(inserted) - (end - start)
    select = f"({SWITCH} == {ident})"

    enclosing = sorted((group for group in pairs(masked)
                        if group[0] < start and group[1] >= end), reverse=True)
    for opened, closed, kind in enclosing:
        if not wrappable(masked, opened, closed, kind):
            continue
        if kind == "{":
            original = text[opened:closed + 1]
            changed = mutated[opened:closed + 1 + delta]
            wrapped = f"({select} ? ({changed}) : ({original}))"
            return text[:opened] + wrapped + text[closed + 1:], kind, (opened, closed + 1)
        original = text[opened + 1:closed]
        changed = mutated[opened + 1:closed + delta]
        wrapped = f"{select} ? ({changed}) : ({original})"
        return text[:opened + 1] + wrapped + text[closed:], kind, (opened + 1, closed)

    # Wrap the whole right-hand side of an assignment
    operator = assignment(masked)
    if operator is None:
        raise PlacementError("no balanced expression and no assignment around the change")
    rhs = operator[0] + operator[1]
    ends = [position for position in top_level(masked, ";") if position >= end]
    if rhs > start or not ends:
        raise PlacementError("change is not inside the right-hand side")
    while text[rhs] in " \t\n":
        rhs += 1
    original = text[rhs:ends[0]]
    changed = mutated[rhs:ends[0] + delta]
    wrapped = f"{select} ? ({changed}) : ({original})"
    return text[:rhs] + wrapped + text[ends[0]:], "rhs", (rhs, ends[0])


def add_declaration(lines):
    text = mask_comments("".join(lines))
    header = re.search(r"\bmodule\b", text)
    if not header:
        raise PlacementError("no module header")
    depth = 0
    for position in range(header.end(), len(text)):
        char = text[position]
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif char == ";" and depth == 0:
            line = text.count("\n", 0, position)
            return lines[:line + 1] + [DECLARATION] + lines[line + 1:]
    raise PlacementError("module header does not end")


def build_copy(source, target, table):
    """Write the schemata copy of rtl/ into target; return {id: (file, line, how) or error}."""
    shutil.rmtree(target, ignore_errors=True)
    shutil.copytree(source, target)
    placed = {}
    edits = {}

    # Find every row on the unmutated text first
    for ident, path, number, _, _, old, new in table:
        try:
            name, index = locate(source, path, number, old)
            with open(os.path.join(source, name)) as handle:
                lines = handle.readlines()
            start, end, inserted = change_span(lines[index], old, new)
            first, last = statement_span(lines, index)
            edits.setdefault(name, []).append((ident, index, first, last, start, end, inserted))
        except PlacementError as error:
            placed[ident] = str(error)

    # Wrap each statement, from the bottom of the file up so line numbers hold
    for name, rows in edits.items():
        with open(os.path.join(source, name)) as handle:
            lines = handle.readlines()
        statements = {}
        for row in rows:
            statements.setdefault((row[2], row[3]), []).append(row)
        taken = []
        for first, last in sorted(statements, key=lambda span: -span[0]):
            group = statements[(first, last)]
            if any(first <= other_last and other_first <= last for other_first, other_last in taken):
                for row in group:
                    placed[row[0]] = "statement overlaps another that holds a row"
                continue
            text = "".join(lines[first:last + 1])

            # Several rows of one statement go in from its end, each in a part left of the others
            limit = len(text)
            done = False
            for ident, index, _, _, start, end, inserted in sorted(
                    group, key=lambda row: -(sum(len(line) for line in lines[first:row[1]]) + row[4])):
                offset = sum(len(line) for line in lines[first:index])
                try:
                    wrapped, how, (begin, finish) = place(text, offset + start, offset + end, inserted, ident)
                except PlacementError as error:
                    placed[ident] = str(error)
                    continue
                if finish > limit:
                    placed[ident] = "statement already holds another row in the same part"
                    continue
                text, limit, done = wrapped, begin, True
                placed[ident] = (name, index + 1, how)
            if done:
                lines[first:last + 1] = [text]
                taken.append((first, last))
        if taken:
            lines = add_declaration(lines)
        with open(os.path.join(target, name), "w") as handle:
            handle.writelines(lines)
    return placed


def main():
    sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
    import mutants_run
    target = sys.argv[1] if len(sys.argv) > 1 else "build/mutants/schemata/rtl"
    placed = build_copy("rtl", target, list(mutants_run.rows()))
    for ident, where in placed.items():
        if isinstance(where, tuple):
            print(f"schemata: row {ident} placed in {where[0]}:{where[1]} ({where[2]})")
        else:
            print(f"schemata: row {ident} NOT PLACED: {where}")
    return 0 if all(isinstance(where, tuple) for where in placed.values()) else 1


if __name__ == "__main__":
    sys.exit(main())

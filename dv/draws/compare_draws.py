#!/usr/bin/env python3
"""Compare the random draws of two Verilator output folders of one testbench"""
import re
import sys
from pathlib import Path

DRAW = re.compile(r'VL_U?RANDOM|\.shuffle\(')
SELF = re.compile(r'\b(?:vlSelfRef\.|vlSelf->|this->)')
PART = re.compile(r'__\d+$')
INSTANCE = re.compile(r'(__V(?:func|task)_\w+?__)\d+(?=__)')
NUMBERED = re.compile(r'(__Vle[A-Za-z]+_|__VCase_h|__Vtemp_)[0-9a-f]+')
STRING = re.compile(r'"(?:\\.|[^"\\])*"')
COMMENT = re.compile(r'//[^\n]*|/\*.*?\*/', re.S)
FUNCTION = re.compile(r'^\S[^\n]*?(\w+)\([^\n]*\)\s*(?:VL_MT_\w+\s*)?\{\n(.*?)^\}', re.S | re.M)
WIDE = re.compile(r'VL_RANDOM_W\((\d+),([\w.>\-\[\]]+)\)')
FILE_SUFFIX = re.compile(r'(__Slow)?(__DepSet_\w+)?(__\d+)?(__Slow)?$')


def widen(match):
    """Write a wide draw as the word draws that a loop would make"""
    words = (int(match.group(1)) + 31) // 32
    return ';'.join(f'{match.group(2)}[{w}U]=VL_RANDOM_I()' for w in range(words))


def inline(piece):
    """Guards of a draw inside ?:, which one build writes as an if"""
    return piece[:DRAW.search(piece).start()].count('?')


def draws_of(body):
    """Every draw of a function body with the number of conditions and loops that guard it

    The count stays the same whether an else-if chain is written as a chain or nested, and
    whether a branch is written as if (!c) or as the else of if (c), as the two builds do.
    """
    lines = [line for line in body.split('\n') if '__Vcoverage' not in line]
    text = re.sub(r'\s+', '', STRING.sub('""', '\n'.join(lines)))
    text = SELF.sub('', text)
    text = INSTANCE.sub(r'\1N', text)
    text = NUMBERED.sub(r'\1N', text)
    text = WIDE.sub(widen, text)
    found = []
    stack = []
    closed = 0
    start = 0
    for mark in re.finditer(r'[;{}]', text):
        position, char = mark.start(), mark.group()
        piece = text[start:position]
        start = position + 1
        guards = sum(stack)
        if char == '{':
            if piece.startswith('elseif'):
                own = closed + 1
                condition_guards = guards + closed
            elif piece == 'else':
                own = closed
                condition_guards = guards
            elif piece.startswith(('if(', 'while(', 'for(', 'switch(')) or piece == 'do':
                own = 1
                condition_guards = guards
            else:
                own = 0
                condition_guards = guards
            if DRAW.search(piece):
                found.append((condition_guards + inline(piece), piece.removeprefix('else')))
            stack.append(own)
        elif char == '}':
            if DRAW.search(piece):
                found.append((guards + inline(piece), piece))
            closed = stack.pop() if stack else 0
        elif DRAW.search(piece):
            found.append((guards + inline(piece), piece))
    return found


def part_index(name):
    match = re.search(r'__(\d+)$', name)
    return int(match.group(1)) if match else -1


def functions_of(folder):
    result = {}
    parts = {}
    for path in sorted(Path(folder).glob('*.cpp')):
        source = path.read_text(errors='replace')
        if not DRAW.search(source):
            continue
        source = COMMENT.sub('', source)
        unit = FILE_SUFFIX.sub('', path.stem)
        for match in FUNCTION.finditer(source):
            if not DRAW.search(match.group(2)):
                continue
            # Join the parts of a function that Verilator split
            draws = draws_of(match.group(2))
            if draws:
                name = PART.sub('', match.group(1))
                parts.setdefault(f'{unit}::{name}', []).append((match.group(1), draws))
    for name, pieces in parts.items():
        for _, draws in sorted(pieces, key=lambda piece: part_index(piece[0])):
            result.setdefault(name, []).extend(draws)
    return result


def main():
    if len(sys.argv) != 3:
        print('usage: compare_draws.py PLAIN_FOLDER COVERAGE_FOLDER')
        return 2
    plain, coverage = (functions_of(folder) for folder in sys.argv[1:])
    if not plain or not coverage:
        print('no draw found in one of the folders, so nothing could be compared')
        return 1
    differ = 0
    for name in sorted(set(plain) | set(coverage)):
        left, right = plain.get(name, []), coverage.get(name, [])
        if left == right:
            continue
        differ += 1
        print(f'{name}: {len(left)} draws without coverage, {len(right)} with')
        for index in range(max(len(left), len(right))):
            a = left[index] if index < len(left) else None
            b = right[index] if index < len(right) else None
            if a != b:
                print(f'  first difference at draw {index + 1}')
                print(f'    without coverage: {a}')
                print(f'    with coverage:    {b}')
                break
    total = sum(len(draws) for draws in coverage.values())
    print(f'{len(coverage)} functions with {total} draws compared, {differ} differ')
    return 1 if differ else 0


if __name__ == '__main__':
    sys.exit(main())

#!/usr/bin/env python3
"""Signal table check of make lint: the csv-table between the comments ".. signal-table-start"
and ".. signal-table-end" of doc/integration.rst must list exactly the ports of the top level
(rtl/top/axl_l2c.sv), in the same order, each with the direction and the packed dimensions of
its declaration (package prefixes dropped), a clock domain (or async, static) and a tie-off
entry.

The ports are read from the module header of the top level, which the house style writes one
port per line ("input logic [dims] name,  // comment"); a header line that is neither a port, a
comment nor the closing bracket fails the check, so that a port the reader does not understand
is never skipped.
Usage: lint/signal_table.py TOP.sv DOC.rst
"""
import re
import sys

PORT = re.compile(r'^\s*(input|output)\s+logic\s*((?:\[[^\]]+\])*)\s*(\w+)\s*,?\s*//.*$')
DOMAINS = {'clk_i', 'pclk_i', 'async', 'clock', 'static'}
DIRS = {'input': 'in', 'output': 'out'}


def norm(dims):
    return re.sub(r'\s+', '', dims.replace('axl_pkg::', '')) or '1'


def top_ports(path):
    text = open(path, encoding='utf-8').read()
    start = text.find(') (\n')
    end = text.find('\n);', start)
    if start < 0 or end < 0:
        sys.exit(f'ERROR: {path}: module header with ") (" and ");" not found')
    ports, bad = [], []
    for line in text[start + 4:end].splitlines():
        s = line.strip()
        if not s or s.startswith('//'):
            continue
        m = PORT.match(line)
        if not m:
            bad.append(s)
            continue
        ports.append((m.group(3), DIRS[m.group(1)], norm(m.group(2))))
    for s in bad:
        print(f'ERROR: {path}: port line not understood: {s}', file=sys.stderr)
    if bad or not ports:
        sys.exit(1)
    return ports


def doc_rows(path):
    lines = open(path, encoding='utf-8').read().splitlines()
    try:
        i0 = lines.index('.. signal-table-start')
        i1 = lines.index('.. signal-table-end')
    except ValueError:
        sys.exit(f'ERROR: {path}: signal table markers not found')
    rows = []
    for line in lines[i0 + 1:i1]:
        s = line.strip()
        if not s.startswith('``'):
            continue
        cols = [c.strip() for c in s.split(';')]
        if len(cols) != 6:
            sys.exit(f'ERROR: {path}: signal table row without six columns: {s}')
        rows.append([c.strip('`') for c in cols])
    return rows


def main():
    top, doc = sys.argv[1], sys.argv[2]
    ports = top_ports(top)
    rows = doc_rows(doc)
    errors = []
    names = [r[0] for r in rows]
    for name, direction, dims in ports:
        if name not in names:
            errors.append(f'{name}: port of {top} missing from the signal table')
            continue
        r = rows[names.index(name)]
        if r[1] != direction:
            errors.append(f'{name}: direction {r[1]} in the table, {direction} in {top}')
        if norm(r[2]) != dims:
            errors.append(f'{name}: width {r[2]} in the table, {dims} in {top}')
        if r[3] not in DOMAINS:
            errors.append(f'{name}: clock domain "{r[3]}" not one of {sorted(DOMAINS)}')
        if not r[4]:
            errors.append(f'{name}: no tie-off entry')
    port_names = [p[0] for p in ports]
    for n in names:
        if n not in port_names:
            errors.append(f'{n}: in the signal table, not a port of {top}')
    if not errors and names != port_names:
        errors.append('signal table order differs from the port order of the top level')
    for e in errors:
        print(f'ERROR: {e}', file=sys.stderr)
    if errors:
        sys.exit(1)
    print(f'signal table: {len(ports)} ports of {top} match {doc}')


if __name__ == '__main__':
    main()

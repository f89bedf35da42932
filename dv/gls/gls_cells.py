#!/usr/bin/env python3
import argparse
import gzip
import io
import os
import re
import sys

GROUP = re.compile(r'^\s*(\w+)\s*\(([^)]*)\)\s*\{')
ATTRIBUTE = re.compile(r'^\s*(\w+)\s*:\s*"?([^";]*)"?\s*;')
TOKEN = re.compile(r"\s*(!|\*|\+|\^|&|\||\(|\)|'|[A-Za-z_][A-Za-z0-9_]*|[01])")
INSTANCE = re.compile(r'^\s*([A-Za-z_][A-Za-z0-9_]*)\s+(\\\S+ |[A-Za-z_][A-Za-z0-9_$]*)\s*\($')
PIN = re.compile(r'^\s*\.(\w+)\((.*)\),?$')
SCALAR = re.compile(r'_[0-9]+_')
SCALAR_REFERENCE = re.compile(r'(?<![\\\w.$])_[0-9]+_(?![\w$])')
SCALAR_DECLARATION = re.compile(r'^\s*wire (_[0-9]+_);$')
MODULE = re.compile(r'^\s*module\s+([A-Za-z_][A-Za-z0-9_]*)\s*[(;]')
MODULE_NAME = re.compile(r'^module\s+(\\\S+ |[A-Za-z_][A-Za-z0-9_$]*)', re.MULTILINE)
OPERATORS = {'!': '~', '*': '&', '&': '&', '+': '|', '|': '|', '^': '^'}


class Cell:
    def __init__(self):
        self.inputs = set()
        self.outputs = set()
        self.functions = {}
        self.state = None
        self.clock = None
        self.next_state = None
        self.unsupported = None


def read_liberty(paths):
    cells = {}
    for path in paths:
        opener = gzip.open if path.endswith('.gz') else open
        stack = []
        with opener(path, 'rt') as text:
            for line in text:
                group = GROUP.match(line)
                if group:
                    kind, name = group.group(1), group.group(2).strip().strip('"')
                    stack.append((kind, name))
                    if kind == 'cell':
                        cells[name] = Cell()
                    elif kind == 'ff' and len(stack) == 3:
                        cells[stack[1][1]].state = [part.strip() for part in name.split(',')]
                    elif kind in ('latch', 'statetable', 'ff_bank', 'latch_bank') and len(stack) == 3:
                        cells[stack[1][1]].unsupported = kind
                    stack = stack if line.count('}') == 0 else stack[:-line.count('}')]
                    continue
                attribute = ATTRIBUTE.match(line)
                if attribute and len(stack) == 3 and stack[0][0] == 'library' and stack[1][0] == 'cell':
                    cell = cells[stack[1][1]]
                    kind, name = stack[2]
                    key, value = attribute.group(1), attribute.group(2).strip()
                    if kind == 'pin' and key == 'direction' and value == 'input':
                        cell.inputs.add(name)
                    elif kind == 'pin' and key == 'direction' and value == 'output':
                        cell.outputs.add(name)
                    elif kind == 'pin' and key == 'function':
                        cell.functions[name] = value
                    elif kind == 'ff' and key == 'clocked_on':
                        cell.clock = value
                    elif kind == 'ff' and key == 'next_state':
                        cell.next_state = value
                    elif kind == 'ff' and key in ('clear', 'preset'):
                        cell.unsupported = 'ff with ' + key
                for _ in range(line.count('}')):
                    stack.pop()
    return cells


def expression(function, values):
    tokens = []
    position = 0
    while position < len(function.rstrip()):
        token = TOKEN.match(function, position)
        if not token:
            raise ValueError(f'cannot read function "{function}"')
        tokens.append(token.group(1))
        position = token.end()

    # a space between two operands is an AND in Liberty
    words = []
    previous = None
    for token in tokens:
        if token == "'":
            raise ValueError(f'postfix negation in "{function}" is not supported')
        operand = token not in OPERATORS and token not in '()'
        if previous is not None and (previous == ')' or previous not in OPERATORS and previous != '(') \
                and (operand or token in ('(', '!')):
            words.append('&')
        if token in OPERATORS:
            words.append(OPERATORS[token])
        elif token in '()':
            words.append(token)
        elif token in ('0', '1'):
            words.append("1'b" + token)
        elif token in values:
            words.append(values[token])
        else:
            raise ValueError(f'function "{function}" names {token}, which has no value')
        previous = token
    return ' '.join(words)


def translate(cells, source, folder, part_size):
    count = 0
    cell_count = 0
    head = []
    parts = []
    registers = []
    driver_part = {}
    lines = iter(source)
    for line in lines:
        instance = INSTANCE.match(line)
        if line.strip() == 'endmodule':
            names = [match.group(1) for match in map(MODULE.match, head) if match]
            if len(names) != 1:
                raise ValueError('cannot read the name of a module')
            with open(os.path.join(folder, names[0] + '.v'), 'w') as out:
                write_module(head, parts, registers, driver_part, out)
            head, parts, registers, driver_part = [], [], [], {}
            cell_count = 0
            continue
        if not instance or instance.group(1) not in cells:
            if not line.lstrip().startswith('(*'):
                head.append(line)
            continue

        name = instance.group(1)
        cell = cells[name]
        connections = {}
        targets = {}
        for pin_line in lines:
            if pin_line.strip() == ');':
                break
            pin = PIN.match(pin_line)
            if not pin:
                raise ValueError(f'cannot read the pins of {instance.group(2)}: {pin_line.strip()}')
            targets[pin.group(1)] = pin.group(2)
            connections[pin.group(1)] = f'({pin.group(2)})'
        if cell.unsupported:
            raise ValueError(f'{name} ({cell.unsupported}) is not supported')
        missing = cell.inputs - connections.keys()
        if missing:
            raise ValueError(f'{instance.group(2)} leaves {", ".join(sorted(missing))} open')
        silent = (cell.outputs & connections.keys()) - cell.functions.keys()
        if silent:
            raise ValueError(f'{name} has no function for {", ".join(sorted(silent))}')

        part = cell_count // part_size
        cell_count += 1
        if part == len(parts):
            parts.append([])
            registers.append({})
        values = dict(connections)
        if cell.state:
            if cell.clock not in ('CLK', '!CLK') or cell.next_state is None:
                raise ValueError(f'{name} is clocked on "{cell.clock}"')
            state = f'gls_state_{count}'
            count += 1
            edge = 'posedge' if cell.clock == 'CLK' else 'negedge'
            parts[part].append(f'    reg {state};\n')
            registers[part].setdefault(f'{edge} {connections["CLK"]}', []).append(
                f'      {state} <= {expression(cell.next_state, values)};\n')
            values[cell.state[0]] = state
            if len(cell.state) > 1:
                values[cell.state[1]] = f'~{state}'
        for pin, function in sorted(cell.functions.items()):
            if pin in targets:
                target = targets[pin].strip()
                if SCALAR.fullmatch(target):
                    driver_part[target] = part
                parts[part].append(f'    assign {target} = {expression(function, values)};\n')


# Icarus looks a signal up by a linear search of its scope, so the nets that
# yosys named _<n>_ are declared in the generate block of their driving cell
# and reached from elsewhere by a hierarchical name.
def write_module(head, parts, registers, driver_part, out):
    def rename(text, part):
        return SCALAR_REFERENCE.sub(
            lambda match: match.group(0) if driver_part.get(match.group(0), part) == part
            else f'gls_part_{driver_part[match.group(0)]}.{match.group(0)}', text)

    for line in head:
        declaration = SCALAR_DECLARATION.match(line)
        if declaration and declaration.group(1) in driver_part:
            continue
        out.write(rename(line, None))

    for part, lines in enumerate(parts):
        out.write(f'  if (1) begin : gls_part_{part}\n')
        out.writelines(f'    wire {net};\n' for net, owner in driver_part.items() if owner == part)
        out.writelines(rename(line, part) for line in lines)
        for event, updates in registers[part].items():
            out.write(f'    always @({rename(event, part)}) begin\n')
            out.writelines(rename(update, part) for update in updates)
            out.write('    end\n')
        out.write('  end\n')
    out.write('endmodule\n')


# Synthesis names a kept module after its instance path, as in
# \cuwb_acq$cuwb_top.u_acq, which cannot serve as a make target or a Verilator
# library name. Such a module takes the name in front of the $ when that is
# unique, and otherwise its escaped name with every other character replaced
# by an underscore.
def plain_module_names(text):
    names = [name.strip() for name in MODULE_NAME.findall(text)]
    escaped = [name[1:] for name in names if name.startswith('\\')]
    taken = [name for name in names if not name.startswith('\\')] + [name.split('$')[0] for name in escaped]
    for name in escaped:
        base = name.split('$')[0]
        plain = base if taken.count(base) == 1 and re.fullmatch(r'[A-Za-z_]\w*', base) \
            else re.sub(r'\W', '_', name)
        text = text.replace(f'\\{name} ', f'{plain} ')
    return text


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('netlist')
    parser.add_argument('folder')
    parser.add_argument('liberty', nargs='+')
    parser.add_argument('--part-size', type=int, default=4096)
    arguments = parser.parse_args()

    cells = read_liberty(arguments.liberty)
    try:
        with open(arguments.netlist) as source:
            text = source.read()
        if 'gls_state_' in text:
            raise ValueError('the netlist already uses the prefix gls_state_')
        os.makedirs(arguments.folder, exist_ok=True)
        translate(cells, io.StringIO(plain_module_names(text)), arguments.folder, arguments.part_size)
    except ValueError as error:
        sys.exit(f'gls_cells: {error}')


if __name__ == '__main__':
    main()

#!/usr/bin/env python3
import argparse
import gzip
import re
import sys

TOKEN = re.compile(
    r'/\*.*?\*/'
    r'|(?P<open>[A-Za-z_][\w.]*)\s*\(\s*(?P<args>[^)]*?)\s*\)\s*\{'
    r'|(?P<close>\})'
    r'|(?P<attr>[A-Za-z_]\w*)\s*:\s*(?P<value>"[^"]*"|[^;\n]*?)\s*;'
    r'|(?P<complex>[A-Za-z_]\w*)\s*\([^;]*?\)\s*;',
    re.S)

STATE_GROUPS = ('ff', 'latch')


def read_text(path):
    opener = gzip.open if path.endswith('.gz') else open
    with opener(path, 'rt', errors='replace') as handle:
        return handle.read().replace('\\\n', ' ')


def parse_cells(path, wanted):
    cells = {}
    stack = []
    for match in TOKEN.finditer(read_text(path)):
        if match.group('open'):
            kind = match.group('open')
            name = match.group('args').strip().strip('"')
            node = {'kind': kind, 'name': name, 'attrs': {}, 'groups': []}
            if stack:
                stack[-1]['groups'].append(node)
            stack.append(node)
        elif match.group('close'):
            if not stack:
                continue
            node = stack.pop()
            if node['kind'] == 'cell' and node['name'] in wanted:
                cells[node['name']] = node
        elif match.group('attr') and stack:
            stack[-1]['attrs'][match.group('attr')] = match.group('value').strip().strip('"')
    return cells


# liberty precedence, tightest first: ' and !, ^, then & * or juxtaposition, then | +
EXPR_TOKEN = re.compile(r"\s*(?:([A-Za-z_]\w*)|([01])|(.))")


class Expression:

    def __init__(self, text):
        self.tokens = []
        for name, constant, symbol in EXPR_TOKEN.findall(text):
            if name:
                self.tokens.append(('name', name))
            elif constant:
                self.tokens.append(('const', constant))
            elif symbol.strip():
                self.tokens.append(('op', symbol))
        self.position = 0
        self.names = set()

    def peek(self):
        return self.tokens[self.position] if self.position < len(self.tokens) else (None, None)

    def take(self):
        token = self.peek()
        self.position += 1
        return token

    def parse(self):
        result = self.parse_or()
        if self.position != len(self.tokens):
            raise ValueError(f'unparsed token {self.peek()}')
        return result

    def parse_or(self):
        terms = [self.parse_and()]
        while self.peek() in (('op', '+'), ('op', '|')):
            self.take()
            terms.append(self.parse_and())
        return terms[0] if len(terms) == 1 else '(' + ' | '.join(terms) + ')'

    def parse_and(self):
        terms = [self.parse_xor()]
        while True:
            kind, value = self.peek()
            if (kind, value) in (('op', '*'), ('op', '&')):
                self.take()
            elif not (kind in ('name', 'const') or (kind, value) in (('op', '('), ('op', '!'))):
                break
            terms.append(self.parse_xor())
        return terms[0] if len(terms) == 1 else '(' + ' & '.join(terms) + ')'

    def parse_xor(self):
        terms = [self.parse_unary()]
        while self.peek() == ('op', '^'):
            self.take()
            terms.append(self.parse_unary())
        return terms[0] if len(terms) == 1 else '(' + ' ^ '.join(terms) + ')'

    def parse_unary(self):
        if self.peek() == ('op', '!'):
            self.take()
            return '(~' + self.parse_unary() + ')'
        kind, value = self.take()
        if kind == 'name':
            self.names.add(value)
            result = value
        elif kind == 'const':
            result = "1'b" + value
        elif (kind, value) == ('op', '('):
            result = self.parse_or()
            if self.take() != ('op', ')'):
                raise ValueError('missing )')
        else:
            raise ValueError(f'unexpected token {value}')
        while self.peek() == ('op', "'"):
            self.take()
            result = '(~' + result + ')'
        return result


def verilog(text):
    return Expression(text).parse()


def single_pin(text):
    # a single pin and the level that asserts it, 1 for high and 0 for low
    text = text.strip()
    inverted = re.fullmatch(r"!\s*([A-Za-z_]\w*)|([A-Za-z_]\w*)\s*'", text)
    if inverted:
        return inverted.group(1) or inverted.group(2), 0
    if re.fullmatch(r'[A-Za-z_]\w*', text):
        return text, 1
    raise ValueError(f'{text} is not a single pin')


def edge_of(text):
    # an asynchronous control is sensitive to the edge that asserts it
    pin, level = single_pin(text)
    return ('posedge ' if level else 'negedge ') + pin


def both_value(attrs, variable):
    # the state of a variable when clear and preset are asserted together
    code = attrs.get('clear_preset_var' + variable)
    return {'L': "1'b0", 'H': "1'b1"}.get(code)


def state_block(group):
    attrs = group['attrs']
    names = [n.strip() for n in group['name'].split(',')]
    state, state_inv = names[0], names[1] if len(names) > 1 else None
    lines = [f'  logic {state};']
    if state_inv:
        lines.append(f'  logic {state_inv};')
    clear = attrs.get('clear')
    preset = attrs.get('preset')
    if group['kind'] == 'ff':
        clock = verilog(attrs['clocked_on'])
        sensitivity = [edge_of(attrs['clocked_on'])]
        if clear:
            sensitivity.append(edge_of(clear))
        if preset:
            sensitivity.append(edge_of(preset))

        # With both controls, releasing one must hand the state to the other,
        # so every edge of the clock and the controls wakes the block, and the
        # last clock level tells the active clock edge from a release.
        if clear and preset:
            sensitivity = [f'{edge} {single_pin(text)[0]}' for text in (attrs['clocked_on'], clear, preset)
                           for edge in ('posedge', 'negedge')]
            lines.append(f'  logic {state}_clock_last;')
        lines.append(f'  always @({" or ".join(sensitivity)}) begin')
        if clear and preset:
            lines.append(f'    {state}_clock_last <= {clock};')

        branches = []
        if clear and preset:
            both = both_value(attrs, '1')
            if both is None:
                raise ValueError('clear and preset together have no defined state')
            branches.append((f'{verilog(clear)} & {verilog(preset)}', both))
        if clear:
            branches.append((verilog(clear), "1'b0"))
        if preset:
            branches.append((verilog(preset), "1'b1"))
        keyword = 'if'
        for condition, value in branches:
            lines.append(f'    {keyword} ({condition}) {state} <= {value};')
            keyword = 'else if'
        update = f'{state} <= {verilog(attrs["next_state"])};'
        if clear and preset:
            lines.append(f'    else if ({clock} & ~{state}_clock_last) {update}')
        else:
            lines.append(f'    else {update}' if branches else f'    {update}')
        lines.append('  end')
    else:
        enable = verilog(attrs['enable'])
        lines.append('  always_latch begin')
        keyword = 'if'
        if clear:
            lines.append(f'    {keyword} ({verilog(clear)}) {state} = 1\'b0;')
            keyword = 'else if'
        if preset:
            lines.append(f'    {keyword} ({verilog(preset)}) {state} = 1\'b1;')
            keyword = 'else if'
        lines.append(f'    {keyword} ({enable}) {state} = {verilog(attrs["data_in"])};')
        lines.append('  end')
    if state_inv:
        lines.append(f'  assign {state_inv} = ~{state};')
    return lines


# The platform's Verilog models are built from UDPs and specify blocks, which
# Verilator does not take, so each cell is written again from its Liberty group.
def model(cell, module_name=None):
    pins = [g for g in cell['groups'] if g['kind'] == 'pin']
    states = [g for g in cell['groups'] if g['kind'] in STATE_GROUPS]
    if any(g['kind'] in ('statetable', 'bus', 'bundle') for g in cell['groups']):
        raise ValueError('statetable, bus and bundle cells are not modelled')
    ports = []
    body = []
    for pin in pins:
        direction = pin['attrs'].get('direction')
        if direction == 'input':
            ports.append(f'  input  logic {pin["name"]}')
        elif direction == 'output':
            function = pin['attrs'].get('function')
            if function is None:
                raise ValueError(f'output {pin["name"]} has no function')
            ports.append(f'  output logic {pin["name"]}')
            body.append(f'  assign {pin["name"]} = {verilog(function)};')
        else:
            raise ValueError(f'pin {pin["name"]} has direction {direction}')
    state_lines = []
    for group in states:
        state_lines += state_block(group)
    return [f'module {module_name or cell["name"]} ('] + [',\n'.join(ports)] + [');'] + state_lines + body + ['endmodule', '']


def used_cells(netlist, known):
    instance = re.compile(r'^\s*([A-Za-z_]\w*)\s+\\?\S+\s*\(', re.M)
    with open(netlist) as handle:
        return sorted({name for name in instance.findall(handle.read()) if name in known})


def cell_names(path):
    return set(re.findall(r'\bcell\s*\(\s*"?([\w]+)"?\s*\)', read_text(path)))


def read_cells(libraries, wanted):
    cells = {}
    for path, names in libraries.items():
        needed = names.intersection(wanted) - cells.keys()
        if needed:
            cells.update(parse_cells(path, needed))
    return cells


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--netlist', required=True)
    parser.add_argument('--out', required=True)
    parser.add_argument('liberty', nargs='+')
    args = parser.parse_args()

    libraries = {path: cell_names(path) for path in args.liberty}
    known = set().union(*libraries.values())
    wanted = used_cells(args.netlist, known)
    if not wanted:
        sys.exit(f'{args.netlist}: no cell of the given libraries is instantiated')

    cells = read_cells(libraries, wanted)

    text = []
    for name in wanted:
        if name not in cells:
            sys.exit(f'{name}: not found in the Liberty files')
        try:
            text += model(cells[name])
        except (KeyError, ValueError) as error:
            sys.exit(f'{name}: {error}')
    with open(args.out, 'w') as handle:
        handle.write('\n'.join(text))
    print(f'{args.out}: {len(wanted)} cells')


if __name__ == '__main__':
    main()

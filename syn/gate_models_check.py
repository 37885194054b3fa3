#!/usr/bin/env python3
import argparse
import itertools
import os
import random
import re
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import gate_models  # noqa: E402

SUFFIX = '_generated'
STATE_ATTRS = {'clocked_on', 'next_state', 'clear', 'preset', 'clear_preset_var1',
               'clear_preset_var2', 'enable', 'data_in', 'power_down_function'}
RESULT = re.compile(r'^result (\S+) vectors (\d+) mismatches (\d+) unknown (\d+) '
                    r'seen0 ([01]+) seen1 ([01]+)$')
DETAIL = re.compile(r'^(mismatch|unknown) (\S+) step (\d+) inputs ([01xz]+) '
                    r'platform ([01xz]+) generated ([01xz]+)$')


def platform_modules(paths):
    modules = {}
    for path in paths:
        with open(path, errors='replace') as handle:
            text = handle.read()
        text = re.sub(r'//[^\n]*', '', text)
        for match in re.finditer(r'^\s*module\s+(\w+)\s*(?:\(([^)]*)\))?\s*;(.*?)^\s*endmodule',
                                 text, re.S | re.M):
            ports = {}
            for kind, names in re.findall(r'^\s*(input|output)\s+([^;]+);', match.group(3), re.M):
                for name in names.split(','):
                    ports[name.strip()] = kind
            modules[match.group(1)] = ports
    return modules


class Cell:

    def __init__(self, node):
        self.name = node['name']
        pins = [g for g in node['groups'] if g['kind'] == 'pin']
        self.inputs = [p['name'] for p in pins if p['attrs'].get('direction') == 'input']
        self.outputs = [p['name'] for p in pins if p['attrs'].get('direction') == 'output']
        self.clocks = {}
        self.controls = {}
        self.latch = False
        for group in node['groups']:
            if group['kind'] not in gate_models.STATE_GROUPS:
                continue
            extra = set(group['attrs']) - STATE_ATTRS
            if extra:
                raise ValueError(f'{group["kind"]} attributes {sorted(extra)} are not checked')
            if group['kind'] == 'latch':
                self.latch = True
            clock, level = gate_models.single_pin(group['attrs'].get('clocked_on') or group['attrs']['enable'])
            self.clocks[clock] = level
            for kind in ('clear', 'preset'):
                if kind in group['attrs']:
                    pin, level = gate_models.single_pin(group['attrs'][kind])
                    self.controls[pin] = level
        self.data = [p for p in self.inputs if p not in self.clocks and p not in self.controls]
        unknown = (set(self.clocks) | set(self.controls)) - set(self.inputs)
        if unknown:
            raise ValueError(f'state group names {sorted(unknown)}, which are not input pins')

    @property
    def sequential(self):
        return bool(self.clocks)


def vector(cell, levels):
    return ''.join(str(levels[p]) for p in reversed(cell.inputs)) or '0'


def combinational_stimulus(cell):
    rows = []
    for values in itertools.product((0, 1), repeat=len(cell.inputs)):
        rows.append(vector(cell, dict(zip(cell.inputs, values))))
    return rows, 0, {}


# One input changes per step, so that no clock edge meets a data or control
# change in the same time step, where the UDPs and the generated models may
# order the events differently.
def sequential_stimulus(cell, steps, generator):
    levels = {p: 1 - level for p, level in cell.clocks.items()}
    levels.update({p: 1 - level for p, level in cell.controls.items()})
    levels.update({p: generator.randint(0, 1) for p in cell.data})
    rows = [vector(cell, levels)]

    # load a known state
    levels.update(cell.clocks)
    rows.append(vector(cell, levels))

    stats = {'captures': 0}
    if len(cell.controls) > 1:
        stats['both'] = 0
    stats.update({f'assert {p}': 0 for p in cell.controls})
    for _ in range(steps):
        choices = [(p, 3.0) for p in cell.clocks]
        choices += [(p, 2.0 / len(cell.data)) for p in cell.data]
        choices += [(p, 1.0 if levels[p] == level else 0.25) for p, level in cell.controls.items()]
        pins, weights = zip(*choices)
        pin = generator.choices(pins, weights)[0]
        levels[pin] ^= 1
        rows.append(vector(cell, levels))

        quiet = all(levels[p] != level for p, level in cell.controls.items())
        if pin in cell.controls and levels[pin] == cell.controls[pin]:
            stats[f'assert {pin}'] += 1
        if len(cell.controls) > 1 and all(levels[p] == level for p, level in cell.controls.items()):
            stats['both'] += 1
        active = all(levels[p] == level for p, level in cell.clocks.items())
        if quiet and active and (cell.latch or pin in cell.clocks):
            stats['captures'] += 1
    return rows, 1, stats


def bench(cell, stimulus_path, count, first):
    width = max(len(cell.inputs), 1)
    outputs = len(cell.outputs)
    module = 'check_' + cell.name

    def connections(bus):
        pins = [f'.{p}(stimulus_now[{i}])' for i, p in enumerate(cell.inputs)]
        pins += [f'.{p}({bus}[{i}])' for i, p in enumerate(cell.outputs)]
        return ', '.join(pins)

    detail = (f'"%s {cell.name} step %0d inputs %b platform %b generated %b", '
              'step, stimulus_now, platform, generated')
    return f'''module {module};
  reg [{width - 1}:0] stimulus [0:{count - 1}];
  reg [{width - 1}:0] stimulus_now;
  wire [{outputs - 1}:0] platform;
  wire [{outputs - 1}:0] generated;
  reg [{outputs - 1}:0] seen0 = 0;
  reg [{outputs - 1}:0] seen1 = 0;
  integer step;
  integer vectors = 0;
  integer mismatches = 0;
  integer unknown = 0;

  {cell.name} platform_cell ({connections('platform')});
  {cell.name}{SUFFIX} generated_cell ({connections('generated')});

  initial begin
    $readmemb("{stimulus_path}", stimulus);
    for (step = 0; step < {count}; step = step + 1) begin
      stimulus_now = stimulus[step];
      #1;
      if (step >= {first}) begin
        if (^platform === 1'bx) begin
          unknown = unknown + 1;
          if (unknown <= 3)
            $display({detail.replace('"%s', '"unknown')});
        end else begin
          vectors = vectors + 1;
          seen0 = seen0 | ~platform;
          seen1 = seen1 | platform;
          if (generated !== platform) begin
            mismatches = mismatches + 1;
            if (mismatches <= 5)
              $display({detail.replace('"%s', '"mismatch')});
          end
        end
      end
    end
    $display("result {cell.name} vectors %0d mismatches %0d unknown %0d seen0 %b seen1 %b",
             vectors, mismatches, unknown, seen0, seen1);
  end
endmodule
''', module


def pin_values(names, bits):
    return ' '.join(f'{name}={bit}' for name, bit in zip(names, reversed(bits)))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--dir', required=True)
    parser.add_argument('--platform', action='append', required=True)
    parser.add_argument('--netlist')
    parser.add_argument('--iverilog', default='iverilog')
    parser.add_argument('--vvp', default='vvp')
    parser.add_argument('--steps', type=int, default=2000)
    parser.add_argument('--seed', type=int, default=1)
    parser.add_argument('liberty', nargs='+')
    args = parser.parse_args()

    os.makedirs(os.path.join(args.dir, 'stimulus'), exist_ok=True)
    failures = []
    for path in args.platform + args.liberty:
        if not os.path.isfile(path):
            sys.exit(f'gate-models-check: {path} not found')

    # cell list
    libraries = {path: gate_models.cell_names(path) for path in args.liberty}
    known = set().union(*libraries.values())
    if args.netlist:
        wanted = gate_models.used_cells(args.netlist, known)
    else:
        wanted = sorted(known)
    if not wanted:
        sys.exit('gate-models-check: no cell to check')
    nodes = gate_models.read_cells(libraries, wanted)
    platform = platform_modules(args.platform)

    models = ['`timescale 1ns/10ps', '']
    cells = []
    not_modelled = []
    for name in wanted:
        try:
            text = gate_models.model(nodes[name], name + SUFFIX)
        except (KeyError, ValueError) as error:
            # A refused library cell cannot reach a gate-top build, because
            # gate_models.py stops on it, so only a netlist makes it a failure.
            (failures if args.netlist else not_modelled).append(f'{name}: not modelled, {error}')
            continue
        try:
            cell = Cell(nodes[name])
        except (KeyError, ValueError) as error:
            failures.append(f'{name}: not tested, {error}')
            continue
        ports = platform.get(name)
        expected = {p: 'input' for p in cell.inputs}
        expected.update({p: 'output' for p in cell.outputs})
        if ports is None:
            failures.append(f'{name}: no platform model')
            continue
        if ports != expected:
            failures.append(f'{name}: platform ports {ports} differ from the Liberty pins {expected}')
            continue
        if not cell.outputs:
            failures.append(f'{name}: no output to compare')
            continue
        models += text
        cells.append(cell)

    # stimulus and testbench
    generator = random.Random(args.seed)
    benches = ['`timescale 1ns/10ps', '']
    instances = []
    plan = {}
    for cell in cells:
        if cell.sequential:
            rows, first, stats = sequential_stimulus(cell, args.steps, generator)
            short = [key for key, value in stats.items() if key != 'both' and value == 0]
            if short:
                failures.append(f'{cell.name}: not tested, the sequence has no {", ".join(short)}')
        else:
            rows, first, stats = combinational_stimulus(cell)
        path = os.path.abspath(os.path.join(args.dir, 'stimulus', cell.name + '.mem'))
        with open(path, 'w') as handle:
            handle.write('\n'.join(rows) + '\n')
        text, module = bench(cell, path, len(rows), first)
        benches.append(text)
        instances.append(f'  {module} {module}_run ();')
        plan[cell.name] = (cell, len(rows) - first, stats)
    benches += ['module gate_models_check;'] + instances + ['endmodule', '']

    models_path = os.path.join(args.dir, 'models.v')
    bench_path = os.path.join(args.dir, 'bench.v')
    with open(models_path, 'w') as handle:
        handle.write('\n'.join(models))
    with open(bench_path, 'w') as handle:
        handle.write('\n'.join(benches))

    # simulation
    binary = os.path.join(args.dir, 'check.vvp')
    build = subprocess.run([args.iverilog, '-g2012', '-o', binary, '-s', 'gate_models_check',
                            bench_path, models_path] + args.platform,
                           capture_output=True, text=True)
    with open(os.path.join(args.dir, 'iverilog.log'), 'w') as handle:
        handle.write(build.stdout + build.stderr)
    if build.returncode != 0:
        print(build.stdout + build.stderr)
        sys.exit(f'gate-models-check: {args.iverilog} failed')
    run = subprocess.run([args.vvp, '-n', binary], capture_output=True, text=True)
    with open(os.path.join(args.dir, 'sim.log'), 'w') as handle:
        handle.write(run.stdout + run.stderr)
    if run.returncode != 0:
        print(run.stdout + run.stderr)
        sys.exit(f'gate-models-check: {args.vvp} failed')

    # results
    results = {}
    for line in (run.stdout + run.stderr).splitlines():
        result = RESULT.match(line)
        detail = DETAIL.match(line)
        if result:
            results[result.group(1)] = result.groups()[1:]
        elif detail and detail.group(2) in plan:
            cell = plan[detail.group(2)][0]
            print(f'{detail.group(1)} {cell.name} step {detail.group(3)}: '
                  f'{pin_values(cell.inputs, detail.group(4))}, '
                  f'platform {pin_values(cell.outputs, detail.group(5))}, '
                  f'generated {pin_values(cell.outputs, detail.group(6))}')
        elif line.strip():
            failures.append(f'simulation output not understood: {line}')

    report = []
    vector_total = 0
    for name, (cell, count, stats) in plan.items():
        if name not in results:
            failures.append(f'{name}: no result')
            continue
        vectors, mismatches, unknown, seen0, seen1 = results[name]
        vectors, mismatches, unknown = int(vectors), int(mismatches), int(unknown)
        vector_total += vectors
        kind = 'latch' if cell.latch else 'flop' if cell.sequential else 'comb'
        extra = ' '.join(f'{key.replace(" ", "_")}={value}' for key, value in stats.items())
        report.append(f'{name:28s} {kind:5s} {len(cell.inputs):2d} inputs {vectors:6d} vectors '
                      f'{mismatches:4d} mismatches {unknown:4d} unknown {extra}')
        if mismatches:
            failures.append(f'{name}: {mismatches} mismatches')
        if unknown:
            failures.append(f'{name}: platform output unknown on {unknown} vectors')
        if vectors + unknown != count:
            failures.append(f'{name}: {vectors + unknown} of {count} vectors ran')
        if cell.sequential and ('0' in seen0 or '0' in seen1):
            failures.append(f'{name}: not tested, an output never took both values')

    with open(os.path.join(args.dir, 'report.txt'), 'w') as handle:
        handle.write('\n'.join(report + not_modelled + failures) + '\n')
    for line in not_modelled:
        print(line)
    for line in failures:
        print('FAIL ' + line)
    sequential = sum(1 for cell, _, _ in plan.values() if cell.sequential)
    print(f'gate-models-check: {len(results)} cells compared ({len(results) - sequential} combinational, '
          f'{sequential} flops and latches), {vector_total} vectors, {len(not_modelled)} library cells '
          f'not modelled, {len(failures)} failures')
    sys.exit(1 if failures else 0)


if __name__ == '__main__':
    main()

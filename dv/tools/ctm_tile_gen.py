#!/usr/bin/env python3
"""Tile netlist and pattern generator

Maps the tile capture logic with Yosys, then simulates random scan patterns on the
mapped netlist with kyupy and writes stimulus and captured responses for every shape.
"""

import argparse
import json
import os
import random
import subprocess
import sys

import numpy as np
from kyupy import bench
from kyupy.logic_sim import LogicSim

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
CASE = os.path.join(ROOT, 'dv', 'tests', 'cases', 'ctm_tile_logic.v')
WIDTH = 16
PULSES = 3
GATES = {'$_AND_': 'and', '$_NAND_': 'nand', '$_OR_': 'or', '$_NOR_': 'nor',
         '$_XOR_': 'xor', '$_XNOR_': 'xnor', '$_NOT_': 'not', '$_BUF_': 'buf'}


def map_netlist(out):
    """Run Yosys and return the mapped module from its JSON netlist."""
    verilog = os.path.join(out, 'ctm_tile_logic_gates.v')
    netlist = os.path.join(out, 'ctm_tile_logic_gates.json')
    script = (f'read_verilog {CASE}; synth -flatten -top ctm_tile_logic; '
              f'abc -g AND,NAND,OR,NOR,XOR,XNOR; opt_clean -purge; '
              f'write_verilog -noattr {verilog}; write_json {netlist}')
    subprocess.run(['yosys', '-q', '-p', script], check=True)
    with open(netlist) as f:
        return json.load(f)['modules']['ctm_tile_logic']


def to_bench(module):
    """Convert the mapped netlist to kyupy's bench form."""
    def net(bit):
        if bit in ('0', '1'):
            raise ValueError('constant net in the tile logic')
        return f'n{bit}'

    lines, inputs, outputs = [], [], []
    for name in ('a', 'b'):
        for i, bit in enumerate(module['ports'][name]['bits']):
            inputs.append(f'{name}{i}')
            lines.append(f'{net(bit)}=buf({name}{i})')
    for cell in module['cells'].values():
        kind = GATES[cell['type']]
        pins = cell['connections']
        ins = [net(pins[p][0]) for p in ('A', 'B') if p in pins]
        lines.append(f'{net(pins["Y"][0])}={kind}({",".join(ins)})')
    for i, bit in enumerate(module['ports']['y']['bits']):
        outputs.append(f'y{i}')
        lines.append(f'y{i}=buf({net(bit)})')
    text = f'input({",".join(inputs)}) output({",".join(outputs)}) ' + ' '.join(lines)
    return bench.parse(text, name='ctm_tile_logic')


def capture(circuit, state):
    """Apply one capture pulse to chain states of shape (patterns, chains, length)."""
    patterns, chains, length = state.shape
    sims = patterns * length
    logic = LogicSim(circuit, sims=sims, m=2)
    full = np.zeros((patterns, WIDTH, length), dtype=np.uint8)
    full[:, :chains, :] = state
    neighbour = np.roll(full, -1, axis=2)
    names = [n.name for n in circuit.io_nodes]
    for i in range(WIDTH):
        for port, source in (('a', full), ('b', neighbour)):
            loc = names.index(f'{port}{i}')
            logic.s[0, loc, 0, :] = np.packbits(source[:, i, :].reshape(sims), bitorder='little')
    logic.s_to_c()
    logic.c_prop()
    logic.c_to_s()
    result = np.zeros_like(state)
    for i in range(chains):
        loc = names.index(f'y{i}')
        bits = np.unpackbits(logic.s[1, loc, 0, :], bitorder='little')[:sims]
        result[:, i, :] = bits.reshape(patterns, length)
    return result


def to_hex(bits):
    value = 0
    for position, bit in enumerate(bits):
        value |= int(bit) << position
    return f'{value:x}'


def stimulus_bit(rng, care):
    # Draw nothing more at full care, so that the default patterns stay as they were
    if care >= 1.0:
        return rng.getrandbits(1)
    return rng.getrandbits(1) if rng.random() < care else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--out', required=True)
    parser.add_argument('--shapes', required=True, help='chains x length list, e.g. 16x412,4x1980')
    parser.add_argument('--patterns', type=int, default=8)
    parser.add_argument('--seed', type=int, default=1)
    parser.add_argument('--care', default='1',
                        help='fraction of stimulus bits that are care bits, the rest zero, as a '
                        'list that the patterns take in turn, e.g. 0.1,0')
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    cares = [float(x) for x in args.care.split(',')]

    # Map the circuit and build kyupy's model of the same netlist
    module = map_netlist(args.out)
    circuit = to_bench(module)
    print(f'tile logic mapped to {len(module["cells"])} gates')

    # Simulate every shape
    with open(os.path.join(args.out, 'patterns.txt'), 'w') as f:
        for shape in args.shapes.split(','):
            chains, length = (int(x) for x in shape.split('x'))
            rng = random.Random(args.seed * 1000003 + chains * 4099 + length)
            state = np.array([[[stimulus_bit(rng, cares[p % len(cares)]) for _ in range(length)]
                               for _ in range(chains)] for p in range(args.patterns)], dtype=np.uint8)
            f.write(f'shape {chains} {length} {args.patterns}\n')
            responses = [state]
            for _ in range(PULSES):
                responses.append(capture(circuit, responses[-1]))
            for p in range(args.patterns):
                for kind in range(PULSES + 1):
                    for c in range(chains):
                        f.write(f'pat {p} {kind} {c} {to_hex(responses[kind][p, c])}\n')
            print(f'shape {chains}x{length}: {args.patterns} patterns simulated')
    f.close()
    return 0


if __name__ == '__main__':
    sys.exit(main())

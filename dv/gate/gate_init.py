"""Random start of the netlist for the gate-level top-level test (dv/gate/run_gate.py).

In a four-state simulation of the netlist from X, registers without reset stay X where the
synthesized logic recombines a register with its own complement: a hold or load multiplexer
becomes, for instance, AND(q, NOT q) or NOR(q, NOT q), 0 for either value of q in hardware but
X for an X q in simulation, so the datapath never leaves X. The test therefore starts the
netlist as hardware starts, from an unknown but definite state, as the RTL benches do
(Verilator's random initial state): this cocotb test, run first at time 0, gives the internal
state net of every flip-flop of the netlist (the cell model's int_fwire_IQ, driven by its
sequential primitive) a value drawn from the seed, and every word of the RAM macros' views a
random word. A flip-flop's model takes the next value from its D input at the first clock
edge, so the drawn value is the register's power-up value. The flip-flops are found by name in
the netlist (ERS_GATE_NETLIST); the seed is ERS_GATE_SEED.
"""

import os
import random
import re

import cocotb
from cocotb.handle import Immediate

FLOP_RE = re.compile(r"^\s+(DFF\w+_ASAP7_75t_R)\s+(\\\S+|\w+)\s*\(", re.M)
MODULE_RE = re.compile(r"^module\s+(\\\S+|\w+)\s*\(", re.M)
INST_RE = re.compile(r"^\s+(\\\S+|\w+)\s+(\\\S+|\w+)\s*\($", re.M)


def _name(tok):
    return tok[1:] if tok.startswith("\\") else tok


def flops_by_module(text):
    """{module name: [flip-flop instance names]} and each module's text span."""
    starts = [(m.start(), _name(m.group(1))) for m in MODULE_RE.finditer(text)]
    spans = {}
    for i, (pos, name) in enumerate(starts):
        end = starts[i + 1][0] if i + 1 < len(starts) else len(text)
        spans[name] = (pos, end)
    flops = {}
    for name, (pos, end) in spans.items():
        flops[name] = {_name(m.group(2)) for m in FLOP_RE.finditer(text, pos, end)}
    return flops, spans


def _child(handle, name):
    """Child of a handle by iteration (see random_start)."""
    for c in handle:
        if c._name == name:
            return c
    raise AssertionError(f"{handle._path} has no {name}")


@cocotb.test()
async def random_start(dut):
    """Random power-up value in every flip-flop and RAM word of the netlist."""
    text = open(os.environ["ERS_GATE_NETLIST"]).read()
    rng = random.Random(int(os.environ.get("ERS_GATE_SEED", "1")))
    flops, spans = flops_by_module(text)
    top = "ers_top"
    pos, end = spans[top]
    # Unit instances of the top: (module, instance) pairs whose module is in the netlist.
    units = [(_name(m.group(1)), _name(m.group(2))) for m in INST_RE.finditer(text, pos, end)
             if _name(m.group(1)) in spans]
    # Children by iteration: a look-up by name takes the dots and brackets of escaped netlist
    # names for hierarchy or an index.
    children = {h._name: h for h in dut}
    scopes = [(dut, top)] + [(children[inst], mod) for mod, inst in units]
    n = 0
    words = 0
    for scope, mod in scopes:
        names = flops[mod]
        rams = {_name(r.group(2)) for r in re.finditer(r"^\s+(fake\w+)\s+(\\\S+|\w+)\s*\(",
                                                        text[spans[mod][0]:spans[mod][1]], re.M)}
        handles = {h._name: h for h in scope}
        for name in sorted(names):
            _child(handles[name], "int_fwire_IQ").set(Immediate(rng.getrandbits(1)))
            n += 1
        for name in sorted(rams):
            mem = _child(_child(handles[name], "u_model"), "mem")
            width = len(mem[0])
            for w in range(len(mem)):
                mem[w].set(Immediate(rng.getrandbits(width)))
                words += 1
    dut._log.info(f"random start: {n} flip-flops, {words} RAM words (seed "
                  f"{os.environ.get('ERS_GATE_SEED', '1')})")
    total = sum(len(f) for f in flops.values())
    if n == 0 or n != total:
        raise AssertionError(f"{n} of the netlist's {total} flip-flops given a value")

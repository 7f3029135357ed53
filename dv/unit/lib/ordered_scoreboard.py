"""In-order scoreboard of the unit benches.

The bench queues one expectation per output transfer: a description of the case (profile,
codeword index, errata) and a check function that returns the list of mismatches of an actual
transfer. Outputs must arrive in the order expected; an output with nothing expected, or an
expectation left at the end, is an error.
"""

from collections import deque

from pyuvm import uvm_component


class OrderedScoreboard(uvm_component):
    def __init__(self, name, parent, max_report=8):
        super().__init__(name, parent)
        self.expected = deque()
        self.errors = []
        self.matched = 0
        self.max_report = max_report

    def expect(self, desc, check):
        self.expected.append((desc, check))

    def flush(self):
        self.expected.clear()

    def pending(self):
        return len(self.expected)

    def error(self, text):
        if len(self.errors) < self.max_report:
            self.logger.error(text)
        self.errors.append(text)

    def receive(self, actual):
        if not self.expected:
            self.error(f"{self.get_name()}: unexpected output at cycle {actual.get('_cycle')}")
            return
        desc, check = self.expected.popleft()
        problems = check(actual)
        if problems:
            self.error(f"{self.get_name()}: {desc} (cycle {actual.get('_cycle')}): "
                       + "; ".join(problems[:6]))
        else:
            self.matched += 1

    def final_errors(self):
        out = list(self.errors)
        if self.expected:
            desc = self.expected[0][0]
            out.append(f"{self.get_name()}: {len(self.expected)} outputs missing, first: {desc}")
        return out

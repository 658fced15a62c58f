from .channels import NUM_WAYS, RSP_COMP_E, RSP_DATA_E, RSP_DATA_S, RSP_NAMES, line_bank, line_set
from .l1_model import EXCLUSIVE, MODIFIED

# A set may hold more lines in the L1 models than it has ways only while back-invalidations for it are in
# flight. Longer than this and the filter has lost a line.
OVERFLOW_LIMIT_CYCLES = 4000


class Invariants:
    """Checks across all L1 models: one writer or many readers, inclusion in the filter, set capacity."""

    def __init__(self, l1s, model, checker):
        self.l1s = l1s
        self.model = model
        self.checker = checker
        self.overflow_since = {}

    def on_grant(self, core, line, opcode, cycle):
        if line in self.model.incoherent:
            return
        for l1 in self.l1s:
            if l1.core == core or not l1.holds(line):
                continue
            state = l1.state(line)
            if opcode in (RSP_DATA_E, RSP_COMP_E):
                self.checker.error(f"{RSP_NAMES[opcode]} line {line:#x} to core {core} while core {l1.core} "
                                   f"holds it in {state}", cycle)
            elif opcode == RSP_DATA_S and state in (EXCLUSIVE, MODIFIED):
                self.checker.error(f"DataS line {line:#x} to core {core} while core {l1.core} holds it in "
                                   f"{state}", cycle)

    def periodic(self, cycle):
        held = {}
        for l1 in self.l1s:
            for line in l1.lines:
                if line in self.model.incoherent:
                    continue
                record = self.model.lines.get(line)
                if record is None or l1.core not in record.presence:
                    self.checker.error(f"inclusion: core {l1.core} holds line {line:#x} in {l1.state(line)} "
                                       "but the filter model has no presence bit for it", cycle)
                held.setdefault((line_bank(line), line_set(line)), set()).add(line)
        for key, lines in held.items():
            if len(lines) > NUM_WAYS:
                since = self.overflow_since.setdefault(key, cycle)
                if cycle - since > OVERFLOW_LIMIT_CYCLES:
                    self.checker.error(f"inclusion: bank {key[0]} set {key[1]:#x} has {len(lines)} lines held "
                                       f"in L1 models since cycle {since}, more than its {NUM_WAYS} ways", cycle)
                    self.overflow_since[key] = cycle
            else:
                self.overflow_since.pop(key, None)
        for key in list(self.overflow_since):
            if key not in held:
                del self.overflow_since[key]

    def holders(self, cores, lines=None):
        """(core, line) of every line that the given cores hold, optionally only of some lines."""
        found = []
        for l1 in self.l1s:
            if l1.core in cores:
                for line in l1.lines:
                    if lines is None or line in lines:
                        found.append((l1.core, line))
        return found

from env.channels import SNP_INVALID
from env.firmware import OP_MAINT, OP_MOVE, OP_WINDOW, SCOPES, command_word
from env.l1_model import EXCLUSIVE, MODIFIED


def line_page(address):
    return address >> 6


def lines_in(lines, base, limit):
    """Lines whose 4 KiB page lies in the byte range [base, limit]."""
    return [address for address in lines if base >> 12 <= line_page(address) <= limit >> 12]


def at_cmd_done(bench, name, check):
    """Runs check(cycle) once, at the next rise of node_irq, which CMD_DONE raises."""
    def hook(cycle):
        bench.irq_hooks.remove(hook)
        problem = check(cycle)
        if problem:
            bench.checker.error(f"at CMD_DONE of {name}: {problem}", cycle)
    bench.irq_hooks.append(hook)


def expect_no_lines(bench, cores, name, lines=None):
    """At CMD_DONE no core of `cores` holds a line (of `lines` when given)."""
    def check(cycle):
        held = bench.invariants.holders(cores, lines)
        if held:
            shown = ", ".join(f"core {core} line {address:#x} in {bench.l1[core].state(address)}"
                              for core, address in held[:6])
            return f"{len(held)} lines still held: {shown}"
        return None
    at_cmd_done(bench, name, check)


class ScopeWatch:
    """The (core, line) pairs that a sweep must reach, taken when the command is written.

    A pair is reached by a snoop of that core for that line, or by the core's own release of the line, since
    the walker handles a line when it passes its set and a core may drop or fetch the line again meanwhile.
    """

    def __init__(self, bench, cores=None, lines=None, owned_only=False):
        self.bench = bench
        self.since = bench.cycle
        self.pairs = set()
        for l1 in bench.l1:
            if cores is not None and l1.core not in cores:
                continue
            for address, entry in l1.lines.items():
                if lines is not None and address not in lines:
                    continue
                if owned_only and entry.state not in (EXCLUSIVE, MODIFIED):
                    continue
                self.pairs.add((l1.core, address))

    def missed(self, until):
        reached = set()
        for cycle, kind, core, item in self.bench.events:
            if cycle < self.since or cycle > until:
                continue
            if kind == "snp":
                reached.add((core, item.line))
            elif kind == "rel":
                reached.add((core, item.line))
        return sorted(self.pairs - reached)


def invalidated_after(bench, core, address, since):
    return [cycle for cycle, kind, c, snp in bench.events
            if kind == "snp" and c == core and snp.line == address and snp.opcode == SNP_INVALID and cycle >= since]


def move_word():
    return command_word(OP_MOVE)


def window_word(w):
    return command_word(OP_WINDOW, window=w)


def maint_word(op, scope, arg=0):
    return command_word(OP_MAINT, maint_op=1 if op == "clean_inv" else 0, scope=SCOPES[scope], arg=arg)

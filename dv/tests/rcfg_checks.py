from env.channels import SNP_INVALID, make_line
from env.firmware import OP_MOVE, OP_WINDOW, command_word
from env.l1_model import EXCLUSIVE, MODIFIED
from env.ref_model import core_domain

SHARED_LINES = 16
PRIVATE_LINES = 32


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


class DomainPools:
    """A line pool per domain, a small pool that all domains share, and private lines for moving cores.

    A core requests lines of its own domain's pool and of the shared pool. With strict mode clear the domain
    pools keep coherence across every swap, so the model checks all of their lines. A shared line loses
    coherence once cores of two domains hold it, which is expected and counted.
    """

    def __init__(self, rng, base, domains, movers=(), private_lines=PRIVATE_LINES):
        self.pools = {domain: [line + make_line(0, 0, domain << 16) for line in base] for domain in domains}
        self.shared = [make_line(index & 1, rng.randrange(1024), 0xF000 + index) for index in range(SHARED_LINES)]
        self.private = {core: [make_line(rng.randrange(2), rng.randrange(1024), 0xE000 + private_lines * core + index)
                               for index in range(private_lines)] for core in movers}
        self.shared_set = set(self.shared)
        self.lost = set()
        self.swaps = []

    def all_lines(self):
        every = [line for pool in self.pools.values() for line in pool] + self.shared
        return every + [line for lines in self.private.values() for line in lines]

    def place(self, bench, masks):
        for l1 in bench.l1:
            l1.config.lines = self.pools[core_domain(masks, l1.core)] + self.shared

    async def prepare_move(self, bench, core, timeout=5000):
        """Moves the core onto its private lines and waits until no request of its old pools is unaccepted.

        A request presented before the command write but accepted after the swap would carry the new domain
        to a line of the old one, so it is not allowed to wait at the closed port.
        """
        l1 = bench.l1[core]
        private = set(self.private[core])
        l1.config.lines = self.private[core]
        await bench.wait_until(lambda: all(r.accepted >= 0 or r.line in private for r in l1.requests.values()),
                               timeout, f"core {core}'s requests of its domain pools to be accepted")

    def moved(self, bench, core, masks):
        self.swaps.append((bench.cycle, core, core_domain(masks, core)))
        self.place(bench, masks)

    def check(self, bench, name):
        """Every line that lost coherence is a shared one. Called before each reset and at the end."""
        incoherent = set(bench.model.incoherent)
        unexpected = sorted(incoherent - self.shared_set)
        self.lost |= incoherent & self.shared_set
        assert not unexpected, (f"{name}: {len(unexpected)} lines outside the shared pool lost coherence, first "
                                f"{unexpected[0]:#x} at cycle {bench.cycle}")

    def report(self, bench, name):
        self.check(bench, name)
        for index, (since, core, domain) in enumerate(self.swaps):
            until = next((cycle for cycle, other, _ in self.swaps[index + 1:] if other == core), bench.cycle)
            lines = {item.line for cycle, kind, c, item in bench.events
                     if kind == "rsp" and c == core and since < cycle <= until}
            checked = len(lines - self.shared_set)
            bench.log.info("%s: core %d got %d lines in domain %d after the swap at cycle %d, %d of them checked "
                           "and %d shared", name, core, len(lines), domain, since, checked, len(lines) - checked)
        bench.log.info("%s: %d of %d shared lines lost coherence", name, len(self.lost), len(self.shared))

import logging


class ProtocolError(AssertionError):
    pass


class Checker:
    """Collects every mismatch with its cycle, so a test can stop at the first one and report the rest."""

    def __init__(self, log=None, fail_fast=True, limit=20):
        self.log = log or logging.getLogger("cocotb.rwz.check")
        self.fail_fast = fail_fast
        self.limit = limit
        self.errors = []
        self.cycle = 0

    def error(self, text, cycle=None):
        cycle = self.cycle if cycle is None else cycle
        entry = f"cycle {cycle}: {text}"
        if len(self.errors) < self.limit:
            self.log.error(entry)
        self.errors.append(entry)

    def check(self, condition, text, cycle=None):
        if not condition:
            self.error(text, cycle)
        return condition

    @property
    def failed(self):
        return bool(self.errors)

    def raise_if_failed(self):
        if self.errors:
            shown = "\n".join(self.errors[:self.limit])
            raise ProtocolError(f"{len(self.errors)} check failures, first:\n{shown}")

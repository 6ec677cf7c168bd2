"""End-of-run checks that all run, and fail together."""


class Checks:
    """Named checks of one point in a test. Each check runs even when an earlier one failed, and
    ``finish`` raises one AssertionError that names every failed check on a line of its own.

    One failed check gives ``NAME: message`` alone, several give a count line first, so a known
    failure that names one check cannot match a run where another check failed too.
    """

    def __init__(self, context=""):
        self.context = context
        self.failed = []

    def expect(self, condition, name, message):
        if not condition:
            self.failed.append(f"{name}: {message() if callable(message) else message}")

    def run(self, name, check, *args, **kwargs):
        """Call ``check``, taking an AssertionError (model errors included) as the failure of ``name``."""
        try:
            check(*args, **kwargs)
        except AssertionError as error:
            self.failed.append(f"{name}: {error}")

    def finish(self):
        if not self.failed:
            return
        prefix = f"{self.context}: " if self.context else ""
        if len(self.failed) == 1:
            raise AssertionError(prefix + self.failed[0])
        names = ", ".join(line.partition(":")[0] for line in self.failed)
        raise AssertionError(f"{prefix}{len(self.failed)} checks failed ({names})\n" + "\n".join(self.failed))

"""Pass and fail bookkeeping shared by the model's self-tests."""

import sys


class SelfTest:
    def __init__(self, name, quiet=False):
        self.name = name
        self.quiet = quiet
        self.checks = 0
        self.failures = []

    def check(self, condition, message):
        self.checks += 1
        if not condition:
            self.failures.append(message)
        if not condition or not self.quiet:
            print(("PASS " if condition else "FAIL ") + message)

    def finish(self, extra=""):
        print(f"{self.name}: {self.checks} checks, {len(self.failures)} failures{extra}")
        sys.exit(1 if self.failures else 0)

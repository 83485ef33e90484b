"""Check lines and scoreboard summary of a top-level run, shared by the runners that read its log."""
import re

SUMMARY = re.compile(r"^firmware errors (\d+), stream violations (\d+), scoreboard mismatches (\d+), clocks (\d+)")
COMPARED = re.compile(r"^scoreboard: (\d+) clocks compared")


class Report:
    """One PASS or FAIL line per check, named <case>.<check> so that dv/known_issues.txt can name it."""

    def __init__(self, case):
        self.case = case
        self.failed = []

    def check(self, name, ok, detail):
        print(f"{'PASS' if ok else 'FAIL'} {self.case}.{name}: {detail}")
        if not ok:
            self.failed.append(name)

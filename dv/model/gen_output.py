"""Output step shared by the table generators."""

import pathlib
import sys


def write_or_check(target, text, check):
    """Writes a generated file, or with check stops with an error where the committed one differs."""
    target = pathlib.Path(target)
    if check:
        if target.read_text() != text:
            sys.exit(f"{target} differs from its generator")
        return
    target.write_text(text)

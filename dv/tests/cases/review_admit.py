"""Drain, abort and slot reuse around an admission."""

from lg_case import Case  # noqa: F401
import lg_ref as ref  # noqa: F401

CASES = {}


def case(function):
    CASES[function.__name__] = function
    return function

"""Row geometry across re-admission of a job slot."""

from lg_case import Case  # noqa: F401
import lg_ref as ref  # noqa: F401

CASES = {}


def case(function):
    CASES[function.__name__] = function
    return function

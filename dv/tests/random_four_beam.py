"""Constrained-random four-beam cases, drawn from one seed as JSON case descriptions."""


def random_case(seed, variant):
    raise NotImplementedError("four-beam draw")

from .layered import COLUMNS, code_parts

RATES = {0: (1, 2), 1: (2, 3), 2: (3, 4), 3: (5, 6)}
BASE_ROWS = {0: 12, 1: 8, 2: 6, 3: 4}
LIFTINGS = {0: 24, 1: 48, 2: 96}

_table = {}


def code_id(rate, lifting):
    return (rate << 2) | lifting


def valid(identifier):
    return (identifier & 3) in LIFTINGS


def all_ids():
    return [code_id(rate, lifting) for rate in RATES for lifting in LIFTINGS]


def install(table):
    """Use table (code id to code) in place of the generated one, as the self-checks do."""
    _table.clear()
    _table.update(table)


def code(identifier):
    if not _table:
        from . import codes
        install(codes.read_table())
    return _table[identifier]


def sizes(identifier):
    """(N, K, Z) of a code id."""
    z = LIFTINGS[identifier & 3]
    mb = BASE_ROWS[identifier >> 2]
    return COLUMNS * z, (COLUMNS - mb) * z, z


def rate(identifier):
    numerator, denominator = RATES[identifier >> 2]
    return numerator / denominator


def check(identifier):
    """Raise if the table's code disagrees with the sizes of its id."""
    layers, z, mb = code_parts(code(identifier))
    n, k, lifting = sizes(identifier)
    if z != lifting or mb != BASE_ROWS[identifier >> 2] or len(layers) != mb:
        raise ValueError(f"code {identifier:#x} has Z {z} and {len(layers)} layers")

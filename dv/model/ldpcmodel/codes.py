"""The LDPC code family as read from the generated code table.

H has its rows in the table's layer order (row l Z + i is check i of layer l) and
its columns in codeword order, the first K being the information bits.
"""

import collections
import functools
import os
import re

import numpy as np
from scipy import sparse

ROOT = os.path.abspath(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", ".."))
TABLE = os.path.join(ROOT, "rtl", "cnr_ldpc_codes.vh")
HAZARD_TABLE = os.path.join(ROOT, "dv", "unit", "ldpc_engine", "cnr_ldpc_codes_hazard.vh")

COLUMNS = 24
RATES = ((1, 2), (2, 3), (3, 4), (5, 6))
RATE_LAYERS = (12, 8, 6, 4)
LIFTS = (24, 48, 96)

Edge = collections.namedtuple("Edge", "layer column shift last")

LAYERS_LINE = re.compile(r"^\s*4'd(\d+):\s*cnr_ldpc_code_layers\s*=\s*4'd(\d+);\s*$")
EDGES_LINE = re.compile(r"^\s*4'd(\d+):\s*cnr_ldpc_code_edges\s*=\s*8'd(\d+);\s*$")
EDGE_LINE = re.compile(
    r"^\s*\{4'd(\d+),\s*8'd(\d+)\}:\s*cnr_ldpc_edge\s*=\s*\{1'b([01]),\s*5'd(\d+),\s*7'd(\d+)\};\s*$")
DEFAULT_LINE = re.compile(r"^\s*default:\s*cnr_ldpc_(code_layers|code_edges|edge)\s*=\s*\d+'d0;\s*$")


class TableError(Exception):
    pass


def code_id(rate_index, lift_index):
    return (rate_index << 2) | lift_index


def rate_index(code):
    return (code >> 2) & 3


def lift_index(code):
    return code & 3


def is_code(code):
    return 0 <= code < 16 and lift_index(code) < len(LIFTS)


def code_ids():
    return [code_id(r, z) for r in range(len(RATES)) for z in range(len(LIFTS))]


def code_name(code):
    numerator, denominator = RATES[rate_index(code)]
    return f"rate {numerator}/{denominator} Z {LIFTS[lift_index(code)]}"


class Code:
    def __init__(self, code, layers, edges):
        self.id = code
        self.rate_index = rate_index(code)
        self.lift_index = lift_index(code)
        self.rate = RATES[self.rate_index]
        self.layers = layers
        self.lift = LIFTS[self.lift_index]
        self.n = COLUMNS * self.lift
        self.k = (COLUMNS - layers) * self.lift
        self.info_columns = COLUMNS - layers
        self.edges = edges
        self.base = np.full((layers, COLUMNS), -1, dtype=np.int64)
        self.layer_columns = [[] for _ in range(layers)]
        for edge in edges:
            self.base[edge.layer, edge.column] = edge.shift
            self.layer_columns[edge.layer].append(edge.column)

    @property
    def name(self):
        return code_name(self.id)

    @functools.cached_property
    def h(self):
        """Parity-check matrix, scipy CSR of uint8, rows in layer order."""
        lanes = np.arange(self.lift)
        rows = np.concatenate([edge.layer * self.lift + lanes for edge in self.edges])
        columns = np.concatenate([edge.column * self.lift + (lanes + edge.shift) % self.lift
                                  for edge in self.edges])
        return sparse.csr_matrix((np.ones(rows.size, dtype=np.uint8), (rows, columns)),
                                 shape=(self.layers * self.lift, self.n))

    def dual_diagonal_layers(self):
        """Layer of each base row in dual-diagonal order (row j holds parity columns kb + j and kb + j + 1).

        Raises TableError when the parity part has no such order.
        """
        kb = self.info_columns
        parity = [frozenset(c - kb for c in columns if c > kb) for columns in self.layer_columns]
        wanted = [frozenset(c for c in (j, j + 1) if 1 <= c < self.layers) for j in range(self.layers)]
        order = []
        for pattern in wanted:
            matches = [layer for layer, found in enumerate(parity) if found == pattern]
            if len(matches) != 1:
                raise TableError(f"code {self.id}: parity part is not dual-diagonal")
            order.append(matches[0])
        return order

    def syndrome(self, bits):
        """Check sums of hard decisions (frames, N) over GF(2), as (frames, M) uint8."""
        bits = np.atleast_2d(np.asarray(bits, dtype=np.int64))
        return (self.h @ bits.T).T.astype(np.int64) % 2


def read_table(path=TABLE):
    """Parse a code table into {code id: Code}. Raises TableError on any line it cannot place."""
    layers, counts, entries = {}, {}, {}
    with open(path, encoding="ascii") as source:
        for number, line in enumerate(source, start=1):
            if "cnr_ldpc_" not in line or line.lstrip().startswith("//") or "function" in line:
                continue
            if DEFAULT_LINE.match(line):
                continue
            match = LAYERS_LINE.match(line)
            if match:
                layers[int(match.group(1))] = int(match.group(2))
                continue
            match = EDGES_LINE.match(line)
            if match:
                counts[int(match.group(1))] = int(match.group(2))
                continue
            match = EDGE_LINE.match(line)
            if match:
                code, index, last, column, shift = (int(g) for g in match.groups())
                if (code, index) in entries:
                    raise TableError(f"{path}:{number}: edge {index} of code {code} given twice")
                entries[(code, index)] = (bool(last), column, shift)
                continue
            raise TableError(f"{path}:{number}: unparsed line: {line.strip()}")

    if set(layers) != set(counts):
        raise TableError(f"{path}: codes with layer counts {sorted(layers)} and edge counts {sorted(counts)}")
    codes = {}
    for code in sorted(layers):
        if not is_code(code):
            raise TableError(f"{path}: entry for code id {code}, which is not a code")
        edges = []
        layer = 0
        for index in range(counts[code]):
            if (code, index) not in entries:
                raise TableError(f"{path}: code {code} misses edge {index}")
            last, column, shift = entries.pop((code, index))
            edges.append(Edge(layer, column, shift, last))
            layer += int(last)
        if layer != layers[code] or not edges[-1].last:
            raise TableError(f"{path}: code {code} has {layer} closed layers, expected {layers[code]}")
        codes[code] = Code(code, layers[code], edges)
    if entries:
        raise TableError(f"{path}: edges of unknown codes or past the edge count: {sorted(entries)[:4]}")
    return codes


@functools.lru_cache(maxsize=None)
def _cached(path):
    return read_table(path)


def load(code, path=TABLE):
    """One code of a table, parsed once per path."""
    return _cached(os.path.abspath(path))[code]

#!/usr/bin/env python3
"""Write rtl/cnr_ldpc_codes.vh, the code table of the LDPC decoder bank.

Twelve quasi-cyclic codes, rates 1/2 to 5/6 each lifted by 24, 48 and 96, listed
block by block in the order that the decoder engine reads them.
"""

import argparse
import math
import random
import sys

import numpy as np
from scipy import sparse

COLUMNS = 24
LIFTS = (24, 48, 96)
RATES = ("1/2", "2/3", "3/4", "5/6")
LAYERS = (12, 8, 6, 4)
SEED = 1
BUDGET = 186

# information column degrees, largest first
PROFILES = {
    12: (6, 6, 6, 6, 6, 6, 3, 3, 3, 3, 3, 3),
    8: (8, 6, 6, 6, 3, 3, 3, 3, 3, 3, 3, 3, 3, 3, 3, 3),
    6: (4, 4, 4, 4, 4, 4, 4, 4, 4, 4, 4, 4, 3, 3, 3, 3, 3, 3),
    4: (4, 4, 4, 4, 4, 4, 4, 4, 4, 4, 4, 4, 4, 4, 4, 4, 3, 3, 3, 3),
}

# design number of the codes whose first shifts were replaced, by code id
DESIGNS = {}

# shift of the weight-3 parity column in its first and last rows
PARITY_SHIFT = 1

PLACEMENT_CANDIDATES = 8
ORDER_MOVES = 20000
SHIFT_PASSES = 4
SHIFT_ROUNDS = 40
REPORT_LATENCIES = (8, 10, 12)


def code_id(rate_index, lift_index):
    return (rate_index << 2) | lift_index


# base matrix

def middle_row(layers):
    return layers // 2


def parity_part(layers):
    """Rows of the dual-diagonal part as {column: shift} per base row."""
    info = COLUMNS - layers
    rows = [dict() for _ in range(layers)]
    rows[0][info] = PARITY_SHIFT
    rows[middle_row(layers)][info] = 0
    rows[layers - 1][info] = PARITY_SHIFT
    for j in range(1, layers):
        rows[j - 1][info + j] = 0
        rows[j][info + j] = 0
    return rows


def place_columns(layers, rng):
    """Row sets of the information columns, keeping row degrees within one and overlaps low."""
    parity = parity_part(layers)
    degree = [len(row) for row in parity]
    placed = []
    for weight in PROFILES[layers]:
        chosen = []
        for _ in range(weight):
            def key(r):
                overlap = sum(1 for rows in placed if r in rows and any(q in rows for q in chosen))
                return (degree[r], overlap, rng.random())
            row = min((r for r in range(layers) if r not in chosen), key=key)
            chosen.append(row)
            degree[row] += 1
        placed.append(sorted(chosen))
    return placed


def base_mask(layers, placed):
    mask = np.zeros((layers, COLUMNS), dtype=bool)
    for column, rows in enumerate(placed):
        mask[rows, column] = True
    for r, row in enumerate(parity_part(layers)):
        for column in row:
            mask[r, column] = True
    return mask


# protograph EXIT

def j_function(sigma):
    return (1.0 - 2.0 ** (-0.3073 * sigma ** (2 * 0.8935))) ** 1.1064


def j_inverse(info):
    info = np.clip(info, 1e-12, 1.0 - 1e-12)
    return (-np.log2(1.0 - info ** (1.0 / 1.1064)) / 0.3073) ** (1.0 / (2 * 0.8935))


def pexit_converges(mask, rate, ebn0_db, iterations=400):
    sigma_channel = math.sqrt(8.0 * rate * 10.0 ** (ebn0_db / 10.0))
    edge = mask.astype(float)
    to_check = np.zeros_like(edge)
    to_variable = np.zeros_like(edge)
    previous = -1.0
    for _ in range(iterations):
        incoming = j_inverse(to_variable) ** 2 * edge
        total = incoming.sum(axis=0, keepdims=True) + sigma_channel ** 2
        to_check = np.where(mask, j_function(np.sqrt(np.maximum(total - incoming, 0.0))), 0.0)
        incoming = j_inverse(1.0 - to_check) ** 2 * edge
        total = incoming.sum(axis=1, keepdims=True)
        to_variable = np.where(mask, 1.0 - j_function(np.sqrt(np.maximum(total - incoming, 0.0))), 0.0)
        app = j_function(np.sqrt((j_inverse(to_variable) ** 2 * edge).sum(axis=0) + sigma_channel ** 2))
        if app.min() > 1.0 - 1e-6:
            return True
        if app.min() < previous + 1e-7:
            return False
        previous = app.min()
    return False


def pexit_threshold(mask, rate):
    low, high = -1.0, 6.0
    while high - low > 0.01:
        middle = 0.5 * (low + high)
        if pexit_converges(mask, rate, middle):
            high = middle
        else:
            low = middle
    return high


def design_base(layers, rng):
    """Best of a few placements by threshold, as (placed, threshold)."""
    rate = (COLUMNS - layers) / COLUMNS
    best = None
    for _ in range(PLACEMENT_CANDIDATES):
        placed = place_columns(layers, rng)
        threshold = pexit_threshold(base_mask(layers, placed), rate)
        if best is None or threshold < best[1] - 1e-9:
            best = (placed, threshold)
    return best


# shifts

def base_cycles(mask):
    """Closed paths of the base graph as lists of (row, column, sign), 4- and 6-cycles."""
    layers = mask.shape[0]
    columns_of = [set(np.flatnonzero(mask[r])) for r in range(layers)]
    four, six = [], []
    for r1 in range(layers):
        for r2 in range(r1 + 1, layers):
            common = sorted(columns_of[r1] & columns_of[r2])
            for a in range(len(common)):
                for b in range(a + 1, len(common)):
                    c1, c2 = common[a], common[b]
                    four.append(((r1, c1, 1), (r2, c1, -1), (r2, c2, 1), (r1, c2, -1)))
    for r1 in range(layers):
        for r2 in range(r1 + 1, layers):
            for r3 in range(r2 + 1, layers):
                for c1 in columns_of[r1] & columns_of[r2]:
                    for c2 in columns_of[r2] & columns_of[r3]:
                        if c2 == c1:
                            continue
                        for c3 in columns_of[r3] & columns_of[r1]:
                            if c3 in (c1, c2):
                                continue
                            six.append(((r1, c1, 1), (r2, c1, -1), (r2, c2, 1), (r3, c2, -1),
                                        (r3, c3, 1), (r1, c3, -1)))
    return four, six


def choose_shifts(layers, placed, lift, rng):
    """Shifts as {(row, column): shift}, parity part fixed."""
    mask = base_mask(layers, placed)
    shift = {}
    for r, row in enumerate(parity_part(layers)):
        for column, value in row.items():
            shift[(r, column)] = value % lift
    free = [(r, c) for c, rows in enumerate(placed) for r in rows]
    four, six = base_cycles(mask)
    through = {edge: ([], []) for edge in free}
    for kind, cycles in enumerate((four, six)):
        for cycle in cycles:
            for position, (r, c, _) in enumerate(cycle):
                if (r, c) in through:
                    through[(r, c)][kind].append((cycle, position))

    def forbidden(edge, weights):
        cost = [0] * lift
        for kind, weight in enumerate(weights):
            for cycle, position in through[edge][kind]:
                total = 0
                known = True
                for index, (r, c, sign) in enumerate(cycle):
                    if index == position:
                        continue
                    value = shift.get((r, c))
                    if value is None:
                        known = False
                        break
                    total += sign * value
                if known:
                    own_sign = cycle[position][2]
                    cost[(-total * own_sign) % lift] += weight
        return cost

    # greedy, then passes that revisit every edge with all others in place
    order = free[:]
    rng.shuffle(order)
    for edge in order:
        cost = forbidden(edge, (1000, 1))
        lowest = min(cost)
        shift[edge] = rng.choice([s for s in range(lift) if cost[s] == lowest])
    for _ in range(SHIFT_ROUNDS):
        for _ in range(SHIFT_PASSES):
            changed = False
            rng.shuffle(order)
            for edge in order:
                cost = forbidden(edge, (1000, 1))
                lowest = min(cost)
                if cost[shift[edge]] > lowest:
                    shift[edge] = rng.choice([s for s in range(lift) if cost[s] == lowest])
                    changed = True
            if not changed:
                break

        # edges left on a 4-cycle are drawn again, to leave the local minimum
        stuck = [edge for edge in order if forbidden(edge, (1, 0))[shift[edge]] > 0]
        if not stuck:
            return shift
        for edge in stuck:
            shift[edge] = rng.randrange(lift)
    raise RuntimeError(f"no shifts without 4-cycles found at Z {lift}")


def code_shifts(seed, rate_index, lift_index, placed, design=None):
    """Shifts of one code from its own random stream, the code's design number selecting the stream."""
    code = code_id(rate_index, lift_index)
    if design is None:
        design = DESIGNS.get(code, 0)
    rng = random.Random(f"{seed} shifts {code} {design}")
    return choose_shifts(LAYERS[rate_index], placed, LIFTS[lift_index], rng)


# lifted graph

def lifted_matrix(layers, shift, lift):
    rows, columns = [], []
    lanes = np.arange(lift)
    for (r, c), s in shift.items():
        rows.append(r * lift + lanes)
        columns.append(c * lift + (lanes + s) % lift)
    rows = np.concatenate(rows)
    columns = np.concatenate(columns)
    return sparse.csr_matrix((np.ones(rows.size, dtype=np.int8), (rows, columns)),
                             shape=(layers * lift, COLUMNS * lift))


def cycle_counts(layers, shift, lift, lengths=(4, 6, 8, 10)):
    """Cycles of each length in the lifted Tanner graph, from closed non-backtracking walks.

    A walk of length L below twice the girth is a cycle, counted 2 L times, so the
    counts are exact up to length 10 once the girth is 6 or more. By the cyclic
    symmetry only walks leaving lane 0 of each base edge are followed.
    """
    matrix = lifted_matrix(layers, shift, lift).tocoo()
    checks = matrix.row
    bits = matrix.col + layers * lift
    count = checks.size
    tails = np.concatenate([bits, checks])
    heads = np.concatenate([checks, bits])
    reverse = np.concatenate([np.arange(count, 2 * count), np.arange(count)])
    order = np.argsort(tails, kind="stable")
    nodes = layers * lift + COLUMNS * lift
    starts = np.searchsorted(tails[order], np.arange(nodes + 1))
    source, target = [], []
    for e in range(2 * count):
        head = heads[e]
        for f in order[starts[head]:starts[head + 1]]:
            if f != reverse[e]:
                source.append(e)
                target.append(f)
    step = sparse.csr_matrix((np.ones(len(source)), (target, source)), shape=(2 * count, 2 * count))
    seeds = []
    for e in range(2 * count):
        check = checks[e % count]
        if check % lift == 0:
            seeds.append(e)
    seeds = np.array(seeds)
    walk = sparse.csr_matrix((np.ones(seeds.size), (seeds, np.arange(seeds.size))),
                             shape=(2 * count, seeds.size)).toarray()
    result = {}
    for length in range(1, max(lengths) + 1):
        walk = step @ walk
        if length in lengths:
            closed = walk[seeds, np.arange(seeds.size)].sum() * lift
            result[length] = int(round(closed / (2 * length)))
    return result


def girth(counts):
    found = [length for length in sorted(counts) if counts[length] > 0]
    return found[0] if found else None


# layer order

def schedule(layers, latency, iterations):
    """Read cycle of every layer's first column under the scoreboard's stall rule."""
    last_write = [0] * COLUMNS
    cycle = 0
    previous_write = -1
    starts = []
    for _ in range(iterations):
        for columns in layers:
            for k, column in enumerate(columns):
                if last_write[column] > cycle:
                    cycle = last_write[column]
                if k == 0:
                    starts.append(cycle)
                last_read = cycle
                cycle += 1
            first_write = max(last_read + latency, previous_write + 1)
            for k, column in enumerate(columns):
                last_write[column] = first_write + k
            previous_write = first_write + len(columns) - 1
    return starts


def cycles_per_iteration(layers, latency, iterations=6):
    starts = schedule(layers, latency, iterations)
    count = len(layers)
    return starts[(iterations - 1) * count] - starts[(iterations - 2) * count]


def two_apart_hazards(layers, latency, iterations=3):
    """Reads that find their column's last pending write in the layer two ahead."""
    writer = {}
    last_write = {}
    cycle = 0
    previous_write = -1
    sequence = 0
    hazards = 0
    for _ in range(iterations):
        for columns in layers:
            for column in columns:
                pending = last_write.get(column, -1)
                if pending >= cycle and writer.get(column) == sequence - 2:
                    hazards += 1
                cycle = max(cycle, pending, 0)
                last_read = cycle
                cycle += 1
            first_write = max(last_read + latency, previous_write + 1)
            for k, column in enumerate(columns):
                last_write[column] = first_write + k
                writer[column] = sequence
            previous_write = first_write + len(columns) - 1
            sequence += 1
    return hazards


def order_layers(rows, cost, rng, moves=ORDER_MOVES):
    """Anneal the layer order and each layer's column order to the lowest cost."""
    current = [row[:] for row in rows]
    rng.shuffle(current)
    current_cost = cost(current)
    best, best_cost = [row[:] for row in current], current_cost
    temperature = 2.0
    for move in range(moves):
        candidate = [row[:] for row in current]
        kind = rng.random()
        if kind < 0.25 and len(candidate) > 2:
            a, b = rng.sample(range(len(candidate)), 2)
            candidate[a], candidate[b] = candidate[b], candidate[a]
        else:
            row = candidate[rng.randrange(len(candidate))]
            a, b = rng.sample(range(len(row)), 2)
            row.insert(b, row.pop(a))
        value = cost(candidate)
        if value <= current_cost or rng.random() < math.exp((current_cost - value) / temperature):
            current, current_cost = candidate, value
            if value < best_cost:
                best, best_cost = [row[:] for row in candidate], value
        temperature = max(0.05, 2.0 * (1.0 - move / moves))
    return best


# table

def table_lines(codes, script_line):
    lines = [
        f"// generated by {script_line}, do not edit",
        "// edges in decoding order: {layer_last, column, shift}",
        "",
        "function automatic [3:0] cnr_ldpc_code_layers(input [3:0] code);",
        "  case (code)",
    ]
    for code in codes:
        lines.append(f"    4'd{code['id']}: cnr_ldpc_code_layers = 4'd{code['layers']};")
    lines += [
        "    default: cnr_ldpc_code_layers = 4'd0;",
        "  endcase",
        "endfunction",
        "",
        "function automatic [7:0] cnr_ldpc_code_edges(input [3:0] code);",
        "  case (code)",
    ]
    for code in codes:
        lines.append(f"    4'd{code['id']}: cnr_ldpc_code_edges = 8'd{len(code['edges'])};")
    lines += [
        "    default: cnr_ldpc_code_edges = 8'd0;",
        "  endcase",
        "endfunction",
        "",
        "function automatic [12:0] cnr_ldpc_edge(input [3:0] code, input [7:0] index);",
        "  case ({code, index})",
    ]
    for code in codes:
        lines.append(f"    // code {code['id']}: rate {code['rate']}, Z {code['lift']}, "
                     f"N {code['lift'] * COLUMNS}, K {(COLUMNS - code['layers']) * code['lift']}")
        for index, (last, column, value) in enumerate(code["edges"]):
            lines.append(f"    {{4'd{code['id']}, 8'd{index}}}: cnr_ldpc_edge = "
                         f"{{1'b{int(last)}, 5'd{column}, 7'd{value}}};")
    lines += [
        "    default: cnr_ldpc_edge = 13'd0;",
        "  endcase",
        "endfunction",
    ]
    return lines


def edge_list(order, rows, shift):
    edges = []
    for columns, row in zip(order, rows):
        for k, column in enumerate(columns):
            edges.append((k == len(columns) - 1, column, shift[(row, column)]))
    return edges


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("-o", "--output", default="cnr_ldpc_codes.vh")
    parser.add_argument("--hazard", metavar="FILE",
                        help="also write the codes here, ordered to provoke hazards two layers apart")
    parser.add_argument("--seed", type=int, default=SEED)
    parser.add_argument("--latency", type=int, default=10,
                        help="cycles from a layer's last read to its first write")
    parser.add_argument("--report", help="write the report here instead of to standard output")
    args = parser.parse_args()

    script_line = f"rtl/gen_ldpc_codes.py --seed {args.seed} --latency {args.latency}"
    report = [script_line, ""]
    codes = {False: [], True: []}
    hazard_report = []
    for rate_index, (rate, layers) in enumerate(zip(RATES, LAYERS)):
        placed, threshold = design_base(layers, random.Random(f"{args.seed} base {rate}"))
        mask = base_mask(layers, placed)
        rows = [list(np.flatnonzero(mask[r])) for r in range(layers)]
        column_degrees = mask.sum(axis=0)
        row_degrees = mask.sum(axis=1)
        report.append(f"rate {rate}: {int(mask.sum())} blocks, information column degrees "
                      f"{' '.join(str(d) for d in column_degrees[:COLUMNS - layers])}, "
                      f"row degrees {' '.join(str(d) for d in row_degrees)}, "
                      f"EXIT threshold {threshold:.2f} dB")

        def stalls(order):
            return cycles_per_iteration(order, args.latency, iterations=4)

        def hazards(order):
            return -two_apart_hazards(order, args.latency)

        orders = {False: order_layers(rows, stalls, random.Random(f"{args.seed} order {rate}"))}
        if args.hazard:
            orders[True] = order_layers(rows, hazards, random.Random(f"{args.seed} hazard {rate}"))
        steady = {latency: cycles_per_iteration(orders[False], latency) for latency in REPORT_LATENCIES}
        base_rows = {}
        for hazard, order in orders.items():
            base_rows[hazard] = []
            for columns in order:
                base_rows[hazard].append(next(r for r in range(layers) if rows[r] == sorted(columns)))
            per_latency = {latency: cycles_per_iteration(order, latency) for latency in REPORT_LATENCIES}
            (hazard_report if hazard else report).append(
                f"  rate {rate} layer order (base rows) " + " ".join(str(r) for r in base_rows[hazard]) +
                ", cycles per iteration " +
                ", ".join(f"{per_latency[latency]} at latency {latency}" for latency in REPORT_LATENCIES) +
                f" (budget {BUDGET}), two-apart hazards per iteration at latency {args.latency} "
                f"{two_apart_hazards(order, args.latency, iterations=3) // 3}")

        for lift_index, lift in enumerate(LIFTS):
            shift = code_shifts(args.seed, rate_index, lift_index, placed)
            counts = cycle_counts(layers, shift, lift)
            report.append(f"  code {code_id(rate_index, lift_index)} Z {lift}: girth {girth(counts)}, cycles " +
                          ", ".join(f"{counts[length]} of length {length}" for length in sorted(counts)) +
                          ", cycles per iteration " + " ".join(str(steady[latency]) for latency in REPORT_LATENCIES) +
                          " at latency " + " ".join(str(latency) for latency in REPORT_LATENCIES))
            for hazard, order in orders.items():
                codes[hazard].append({
                    "id": code_id(rate_index, lift_index),
                    "rate": rate,
                    "lift": lift,
                    "layers": layers,
                    "edges": edge_list(order, base_rows[hazard], shift),
                })

    with open(args.output, "w", encoding="ascii") as out:
        out.write("\n".join(table_lines(codes[False], script_line)) + "\n")
    if args.hazard:
        with open(args.hazard, "w", encoding="ascii") as out:
            out.write("\n".join(table_lines(codes[True], script_line + " --hazard")) + "\n")
        report += ["", "hazard order"] + hazard_report
    text = "\n".join(report) + "\n"
    if args.report:
        with open(args.report, "w", encoding="ascii") as out:
            out.write(text)
    else:
        sys.stdout.write(text)


if __name__ == "__main__":
    main()

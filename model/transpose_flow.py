#!/usr/bin/env python3
# Transpose flow model

import sys
import time

import numpy as np

SIZE = 6
NODES = SIZE * SIZE
NORTH, EAST, SOUTH, WEST = range(4)
STEP = [(0, 1), (1, 0), (0, -1), (-1, 0)]

DATA_FLITS = 8
RESPONSE_FLITS = DATA_FLITS + 1
TARGET = 0.22
RATE_STEP = 0.005

# Loads at which the selection rules act, in flits per cycle. A link that is
# busy every cycle keeps about 7 of its 12 credits free, so free credits are
# taken as 12 - 5 * load, and a THRESH of 8 on them is crossed at 0.8. The
# floored measure of the current rule (free credits less waiting flits) is taken
# to read 0 from FLOOR_LOAD upward, and its THRESH of 6 is crossed at half that.
FLOOR_LOAD = 0.9
TRIGGER_LOAD = 0.8


def report(text):
    print(text, flush=True)


def node_index(x, y):
    return y * SIZE + x


def neighbour(node, direction):
    x, y = node % SIZE + STEP[direction][0], node // SIZE + STEP[direction][1]
    return node_index(x, y) if 0 <= x < SIZE and 0 <= y < SIZE else -1


NEIGHBOUR = np.array([[neighbour(n, d) for d in range(4)] for n in range(NODES)])
SENDERS = [np.nonzero(NEIGHBOUR[:, d] >= 0)[0] for d in range(4)]


def admissible(node, source, destination):
    """Chiu's minimal odd-even set at node for a packet from source to destination."""
    cx, cy = node % SIZE, node // SIZE
    dx, dy = destination % SIZE - cx, destination // SIZE - cy
    vertical = NORTH if dy > 0 else SOUTH
    if dx == 0:
        return [] if dy == 0 else [vertical]
    if dx > 0:
        if dy == 0:
            return [EAST]
        outputs = []
        if cx % 2 == 1 or cx == source % SIZE:
            outputs.append(vertical)
        if (destination % SIZE) % 2 == 1 or dx != 1:
            outputs.append(EAST)
        return outputs
    return [WEST, vertical] if dy != 0 and cx % 2 == 0 else [WEST]


class Flows:
    """Read requests and responses of the transpose, and the loose shares that fall back."""

    def __init__(self, mode):
        rows = []

        # List each requester's requests and responses, per unit of its data rate
        for requester in range(NODES):
            target = node_index(SIZE - 1 - requester % SIZE, SIZE - 1 - requester // SIZE)
            request_paths = (0, 1) if mode == "dual-path" else (0,)
            for path in request_paths:
                rows.append((requester, target, 1.0 / DATA_FLITS / len(request_paths), requester, True, path))
            for path in (0, 1):
                rows.append((target, requester, 0.5 * RESPONSE_FLITS / DATA_FLITS, requester, False, path))
        columns = list(zip(*rows))
        self.source, self.destination, self.weight, self.owner, self.strict, self.path = map(np.array, columns)
        self.count = len(rows)
        self.owner_matrix = np.zeros((NODES, self.count))
        self.owner_matrix[self.owner, np.arange(self.count)] = self.weight

        # Tabulate the admissible set and the preferred and other output at every node
        self.allowed = np.zeros((self.count, NODES, 4), bool)
        self.preferred = np.full((self.count, NODES), -1)
        self.other = np.full((self.count, NODES), -1)
        self.axis_hops = np.zeros((self.count, NODES, 4), int)
        for k in range(self.count):
            for node in range(NODES):
                outputs = admissible(node, self.source[k], self.destination[k])
                self.allowed[k, node, outputs] = True
                if len(outputs) == 2:
                    vertical, horizontal = sorted(outputs, key=lambda d: d not in (NORTH, SOUTH))
                    first, second = (vertical, horizontal) if self.path[k] == 0 else (horizontal, vertical)
                    self.preferred[k, node], self.other[k, node] = first, second
                elif outputs:
                    self.preferred[k, node] = outputs[0]
                dx = abs(self.destination[k] % SIZE - node % SIZE)
                dy = abs(self.destination[k] // SIZE - node // SIZE)
                self.axis_hops[k, node] = [dy, dx, dy, dx]
        self.two_way = (self.other >= 0) & ~self.strict[:, None]
        self.fallback = np.zeros((self.count, NODES))

    def spread(self):
        """Traffic of each flow per node and output, per unit of flow."""
        share = np.zeros((self.count, NODES, 4))
        rows, nodes = np.nonzero(self.preferred >= 0)
        share[rows, nodes, self.preferred[rows, nodes]] = 1.0 - self.fallback[rows, nodes]
        rows, nodes = np.nonzero(self.other >= 0)
        share[rows, nodes, self.other[rows, nodes]] += self.fallback[rows, nodes]
        mass = np.zeros((self.count, NODES))
        mass[np.arange(self.count), self.source] = 1.0
        per_flow = np.zeros((self.count, NODES, 4))
        for _ in range(2 * SIZE - 2):
            moved = mass[:, :, None] * share
            per_flow += moved
            mass = np.zeros_like(mass)
            for direction in range(4):
                senders = SENDERS[direction]
                mass[:, NEIGHBOUR[senders, direction]] += moved[:, senders, direction]
        return per_flow

    def tile_loads(self):
        """Load of every link per unit of data rate of each requester."""
        return (self.owner_matrix @ self.spread().reshape(self.count, -1)).reshape(NODES, NODES, 4)

    def off_path_share(self, rates):
        """Share of loose two-way traffic that leaves off its PATH axis."""
        traffic = self.spread().sum(axis=2) * (self.weight * rates[self.owner])[:, None]
        traffic = np.where(self.two_way, traffic, 0.0)
        return (traffic * self.fallback).sum() / traffic.sum()


def link_loads(flows, rates):
    return np.einsum("t,tnd->nd", rates, flows.tile_loads())


def pick(table, direction):
    rows, nodes = np.indices(direction.shape)
    return table[rows, nodes, np.maximum(direction, 0)]


def look_ahead(flows, loads, depth):
    """Worst load over the next depth links on each output, taking the best admissible turn."""
    ahead = np.where(flows.allowed, loads[None], 0.0)
    for _ in range(depth - 1):
        best = np.where(flows.allowed, ahead, np.inf).min(axis=2)
        best[np.isinf(best)] = 0.0
        ahead = np.where(flows.allowed, np.maximum(loads[None], best[:, np.maximum(NEIGHBOUR, 0)]), 0.0)
    return ahead


def wants_fallback(flows, loads, rule, depth):
    """Loose shares whose rule takes the other output at the present loads."""
    if rule == "current":
        straight = loads[np.maximum(NEIGHBOUR, 0), np.arange(4)]
        straight[NEIGHBOUR < 0] = 0.0
        seen = np.where(flows.axis_hops >= 2, np.maximum(loads, straight)[None], loads[None])
        seen = np.minimum(seen, FLOOR_LOAD)
        preferred, other = pick(seen, flows.preferred), pick(seen, flows.other)
        return (preferred > FLOOR_LOAD / 2) & (other < preferred - 1e-9)
    seen = look_ahead(flows, loads, depth)
    preferred, other = pick(seen, flows.preferred), pick(seen, flows.other)
    return (preferred > TRIGGER_LOAD) & (other < preferred - 1e-9)


def settle(flows, rate, rule, depth, steps):
    """Move every loose share a small step towards its rule's choice, with the gain falling."""
    rates = np.full(NODES, rate)
    for step in range(steps):
        gain = 0.02 * (1.0 - step / steps) + 0.002
        move = np.where(wants_fallback(flows, link_loads(flows, rates), rule, depth), gain, -gain)
        flows.fallback = np.clip(flows.fallback + np.where(flows.two_way, move, 0.0), 0.0, 1.0)
    return link_loads(flows, rates)


def ramp(rule, depth=1):
    """Raise the offered rate of every tile in steps, letting the shares settle at each."""
    flows = Flows("dual-path")
    limit, limit_loads, over = 0.0, None, False
    for rate in np.arange(0.150, 0.3001, RATE_STEP):
        loads = settle(flows, rate, rule, depth, steps=60)
        over = over or loads.max() > 1.0
        if not over:
            limit, limit_loads = rate, loads
        elif rate >= TARGET:
            break
    settle(flows, TARGET, rule, depth, steps=200)
    return flows, limit, limit_loads


def jump(rule, depth=1):
    """Offer the target rate at once from all-preferred shares, as a closed-loop start-up does."""
    flows = Flows("dual-path")
    settle(flows, TARGET, rule, depth, steps=300)
    return flows


def max_min_rates(flows):
    """Max-min fair data rate of every tile with the shares held, each link at most 1."""
    per_tile = flows.tile_loads().reshape(NODES, -1)
    rates = np.zeros(NODES)
    active = np.ones(NODES, bool)
    used = np.zeros(per_tile.shape[1])
    while active.any():
        growth = per_tile[active].sum(axis=0)
        room = np.where(growth > 1e-12, (1.0 - used) / np.maximum(growth, 1e-12), np.inf)
        step = room.min()
        rates[active] += step
        used += step * growth
        full = used >= 1.0 - 1e-9
        active &= ~(per_tile[:, full] > 1e-9).any(axis=1)
    return rates


def cheapest_route(flows, k, prices):
    """Cheapest admissible route of flow k under per-link prices, and its cost."""
    destination = flows.destination[k]
    distance = np.abs(np.arange(NODES) % SIZE - destination % SIZE) + np.abs(np.arange(NODES) // SIZE - destination // SIZE)
    cost = np.full(NODES, np.inf)
    choice = np.full(NODES, -1)
    cost[destination] = 0.0
    for node in np.argsort(distance, kind="stable"):
        for direction in np.nonzero(flows.allowed[k, node])[0]:
            value = prices[node, direction] + cost[NEIGHBOUR[node, direction]]
            if value < cost[node]:
                cost[node], choice[node] = value, direction
    route = np.zeros((NODES, 4))
    node = flows.source[k]
    while node != destination:
        route[node, choice[node]] = 1.0
        node = NEIGHBOUR[node, choice[node]]
    return route, cost[flows.source[k]]


def best_split(mode, iterations=600):
    """Worst link per unit rate with the loose responses split at best and the strict requests fixed."""
    flows = Flows(mode)
    loose = np.nonzero(~flows.strict)[0]

    # Load the strict requests on their fixed paths
    flows.owner_matrix[:, loose] = 0.0
    fixed = flows.tile_loads().sum(axis=0)

    # Shift each response towards its cheapest route under exponential link prices
    part = {k: cheapest_route(flows, k, np.ones((NODES, 4)))[0] * flows.weight[k] for k in loose}
    lower, upper, best = 0.0, np.inf, None
    for step in range(iterations):
        loads = fixed + sum(part.values())
        if loads.max() < upper:
            upper, best = loads.max(), loads.copy()
        prices = np.exp((20.0 + step * 0.5) * (loads - loads.max()))
        prices[NEIGHBOUR < 0] = 0.0
        prices /= prices.sum()

        # Bound the worst link from below by the cost of the cheapest routing at these prices
        bound = (prices * fixed).sum()
        gamma = 2.0 / (step + 3.0)
        for k in loose:
            route, cost = cheapest_route(flows, k, prices)
            bound += flows.weight[k] * cost
            part[k] = (1.0 - gamma) * part[k] + gamma * flows.weight[k] * route
        lower = max(lower, bound)
        if step % 200 == 0:
            report(f"  {mode}: step {step}, worst link between {lower:.3f} and {upper:.3f} per unit rate")
    return lower, upper, best


def cut(loads):
    """Column 2 and 3 links between rows 2 and 3, north and south."""
    return [loads[node_index(column, row), direction]
            for column in (2, 3) for row, direction in ((2, NORTH), (3, SOUTH))]


def row_cut(loads):
    return " ".join(f"{loads[node_index(column, 2), NORTH]:.2f}" for column in range(SIZE))


def cut_text(loads):
    return "  ".join(f"{value:6.3f}" for value in cut(loads))


RULES = [
    ("a", "current", 1, "current rule: floored measure with the report, other output read better"),
    ("b", "signed", 1, "own free credits trigger, signed measure of the two own outputs decides"),
    ("d1", "ahead", 2, "as b, over the output and the neighbour's flags (one hop back)"),
    ("d2", "ahead", 3, "as b, over flags from two routers ahead"),
    ("dr", "ahead", 2 * SIZE, "as b, over flags along the whole remaining route"),
]


def main():
    started = time.time()
    report("transpose flow model: 6x6 mesh, tile (x,y) reads 256-byte blocks from (5-x,5-y), dual-path mode")
    summary = []

    # Check the budget with every loose share on its preferred axis
    flows = Flows("dual-path")
    per_unit = link_loads(flows, np.ones(NODES))
    report(f"preferred axis only: worst link {per_unit.max():.3f} per unit rate, rate {1 / per_unit.max():.3f}")

    # Settle each selection rule on a rising offered rate, and once more from a start at the target
    for label, rule, depth, text in RULES:
        report(f"rule {label}: {text}")
        flows, limit, limit_loads = ramp(rule, depth)
        report(f"  every tile at {limit:.3f} with no link above 1, row 2 to 3 north links by column: "
               f"{row_cut(limit_loads)}")
        settled = []
        for start, state in (("ramp", flows), ("jump", jump(rule, depth))):
            rates = max_min_rates(state)
            loads = link_loads(state, rates)
            off_path = state.off_path_share(rates)
            report(f"  {start} to an offered {TARGET}: fair lowest tile {rates.min():.3f} (tile {rates.argmin()}), "
                   f"mean {rates.mean():.3f}, {100 * off_path:.1f}% of two-way loose traffic off its PATH axis, "
                   f"row 2 to 3 north links by column: {row_cut(loads)}")
            settled.append((rates.min(), rates.mean(), off_path, loads))
        for row in (0, 1, 2):
            source = node_index(1, row)
            k = np.nonzero((flows.source == source) & ~flows.strict & (flows.path == 1))[0][0]
            report(f"  PATH 1 response from (1,{row}): {flows.fallback[k, source]:.2f} leaves on Y at the source")
        summary.append((label, limit, limit_loads, settled))

    # Bound every rule by the best split over the admissible routes
    bounds = []
    for mode in ("dual-path", "odd-even"):
        report(f"rule c: best split of the responses over their admissible routes, {mode} mode")
        lower, upper, loads = best_split(mode)
        report(f"  worst link {upper:.3f} per unit rate (bound {lower:.3f}), every tile at {1 / upper:.3f} "
               f"(at most {1 / lower:.3f})")
        bounds.append((f"c {mode}", 1 / upper, loads / upper))

    # Vary the trigger load of the rules that see downstream
    report(f"trigger load sensitivity, every tile's rate with no link above 1 (steps of {RATE_STEP})")
    global TRIGGER_LOAD
    nominal = TRIGGER_LOAD
    sensitivity = []
    for trigger in (0.6, 0.8, 0.95):
        TRIGGER_LOAD = trigger
        limits = [ramp(rule, depth)[1] if trigger != nominal else entry[1]
                  for (label, rule, depth, _), entry in zip(RULES[1:], summary[1:])]
        sensitivity.append((trigger, limits))
        report(f"  trigger {trigger}: " + ", ".join(f"{label} {limit:.3f}" for (label, *_), limit
                                                      in zip(RULES[1:], limits)))
    TRIGGER_LOAD = nominal

    # Print the tables
    columns = "col2 N  col2 S  col3 N  col3 S"
    report("")
    report("model figures, dual-path mode, flits per cycle on the links between rows 2 and 3")
    report(f"rule         every tile  {columns}")
    for label, limit, limit_loads, _ in summary:
        report(f"{label:<12}{limit:11.3f}  {cut_text(limit_loads)}")
    for label, rate, loads in bounds:
        report(f"{label:<12}{rate:11.3f}  {cut_text(loads)}")
    for index, start in enumerate(("after the ramp", "from a start at the target")):
        report("")
        report(f"offered {TARGET} {start}, max-min fair rates with the shares held")
        report(f"rule   lowest    mean  off PATH  {columns}")
        for label, _, _, settled in summary:
            lowest, mean, off_path, loads = settled[index]
            report(f"{label:<5}{lowest:7.3f}  {mean:6.3f}  {100 * off_path:7.1f}%  {cut_text(loads)}")
    report("")
    report("trigger     " + "  ".join(f"{label:>5}" for label, *_ in RULES[1:]))
    for trigger, limits in sensitivity:
        report(f"{trigger:<10}" + "  ".join(f"{limit:5.3f}" for limit in limits))
    report(f"target {TARGET} at every tile; model run took {time.time() - started:.0f} s")
    return 0


if __name__ == "__main__":
    sys.exit(main())

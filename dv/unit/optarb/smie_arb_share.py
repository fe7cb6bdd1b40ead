#!/usr/bin/env python3
"""Cycle model of the arbiter's a0, a1 and a2 choices and the shares they give.

The model follows smie_arb, smie_arb_group and smie_arb_source register by
register for the parts that decide shares: list counts, slot and requester
deficits, round-robin pointers, class turns, the MAC-slot meter and the
pick history. Caps are given as windows per source, and credits, refusals and
key holds are left out. The share of a source is the one of doc/interface.rst
(Arbitration). The share of a slot divides the MAC slots granted to its port
among the port's backlogged slots by slot weight.

Variants of the choice and the charge:
  current  the arbiter as it is
  highest  a pick without credit goes to the requester of highest deficit
  floor    every deficit is floored at minus the largest MAC cost after its charge
  alone    a pick made while no other requester of its level has a candidate is
           charged only down to zero
  ready    as alone, and a pick at a refill goes first to a requester that is
           positive after the refill, at a2 and in the slot and group choices
"""

import argparse
import sys

NUM_SRCS = 5
SRC_MAINT = 4
NUM_REQS = NUM_SRCS + 1
GROUP_SLOTS = 8
WEIGHT_W = 8
DEFICIT_W = WEIGHT_W + 2
DEFICIT_FLOOR = -(2 ** (DEFICIT_W - 2))
MAX_COST = 2
METER_CAP = 2
SAT_COUNT = 7
FLOOD_DEPTH = 16
WINDOW = 10000

READ, WRITE, PARTIAL = 0, 1, 2
NUM_CLASSES = 4
COST = {READ: 1, WRITE: 1, PARTIAL: 2}

VARIANTS = ("current", "highest", "floor", "alone", "ready")


def quantum(weight):
    return 1 if weight == 0 else weight


def refill(deficit, weight, backlog):
    total = deficit + quantum(weight)
    if not backlog:
        return 0 if total > 0 else total
    if deficit > 0:
        return quantum(weight)
    return total


def lowest(vec):
    return vec & -vec


def rotate(vec, from_mask):
    upper = vec & from_mask
    return lowest(upper) if upper else lowest(vec)


def above(onehot, width):
    return ~((onehot - 1) | onehot) & ((1 << width) - 1)


def index_of(onehot):
    return onehot.bit_length() - 1


def charge(variant, deficit, cost, alone):
    """Deficit after the charge of a pick, before any refill."""
    if variant == "floor":
        return max(deficit - cost, -MAX_COST)
    if deficit <= DEFICIT_FLOOR:
        return deficit
    charged = deficit - cost
    if variant in ("alone", "ready") and alone and charged < 0:
        return min(deficit, 0)
    return charged


def highest(vec, deficits, from_mask, width):
    """Eligible requester of highest deficit, ties in round-robin order."""
    best = max(deficits[i] for i in range(width) if vec >> i & 1)
    tied = sum(1 << i for i in range(width) if vec >> i & 1 and deficits[i] == best)
    return rotate(tied, from_mask)


class Pick:
    __slots__ = ("valid", "src", "slot", "cls", "cost", "refill", "alone_slot")

    def __init__(self):
        self.valid = False
        self.src = 0
        self.slot = 0
        self.cls = 0
        self.cost = 0
        self.refill = False
        self.alone_slot = False

    def same_list(self, src, slot, cls):
        return self.valid and self.src == src and self.slot == slot and self.cls == cls


class Cand:
    __slots__ = ("valid", "positive", "ready", "slot", "cls", "count", "alone")

    def __init__(self):
        self.valid = False
        self.positive = False
        self.ready = False
        self.slot = 0
        self.cls = 0
        self.count = 0
        self.alone = False


class Group:
    def __init__(self, src, index, slots):
        self.src = src
        self.index = index
        self.slots = slots
        self.deficit = [0] * GROUP_SLOTS
        self.turn = [(1 << NUM_CLASSES) - 1] * GROUP_SLOTS
        self.ptr = (1 << GROUP_SLOTS) - 1
        self.cand_q = Cand()
        self.backlog = 0

    def offer(self, model, cap_room_q):
        normal = 0
        positive = 0
        ready = 0
        backlog = 0
        first_class = [0] * GROUP_SLOTS
        for j in range(GROUP_SLOTS):
            slot = self.index * GROUP_SLOTS + j
            classes = 0
            for c in range(NUM_CLASSES):
                if model.count[self.src][slot][c] > 0:
                    backlog |= 1 << j
                    if cap_room_q:
                        classes |= 1 << c
            if classes:
                normal |= 1 << j
                first_class[j] = rotate(classes, self.turn[j])
                if self.deficit[j] > 0:
                    positive |= 1 << j
                weight = model.slot_weight.get((self.src, slot), 1)
                if self.deficit[j] + quantum(weight) > 0:
                    ready |= 1 << j
        self.backlog = backlog
        cand = Cand()
        if normal:
            if positive:
                first = rotate(positive, self.ptr)
            elif model.variant == "highest":
                first = highest(normal, self.deficit, self.ptr, GROUP_SLOTS)
            elif model.variant == "ready" and ready:
                first = rotate(ready, self.ptr)
            else:
                first = rotate(normal, self.ptr)
            j = index_of(first)
            cand.valid = True
            cand.positive = positive != 0
            cand.ready = ready != 0
            cand.slot = self.index * GROUP_SLOTS + j
            cand.cls = index_of(first_class[j])
            cand.count = min(model.count[self.src][cand.slot][cand.cls], SAT_COUNT)
            cand.alone = normal == first
            self.ptr_d = above(first, GROUP_SLOTS)
        else:
            self.ptr_d = self.ptr
        self.cand_d = cand

    def update(self, model, pick_q):
        self.cand_q = self.cand_d
        self.ptr = self.ptr_d
        if not pick_q.valid or pick_q.src != self.src:
            return
        here = pick_q.slot // GROUP_SLOTS == self.index
        for j in range(GROUP_SLOTS):
            deficit = self.deficit[j]
            if here and pick_q.slot % GROUP_SLOTS == j:
                deficit = charge(model.variant, deficit, pick_q.cost, pick_q.alone_slot)
                self.turn[j] = above(1 << pick_q.cls, NUM_CLASSES)
            if pick_q.refill:
                slot = self.index * GROUP_SLOTS + j
                deficit = refill(deficit, model.slot_weight.get((self.src, slot), 1),
                                 self.backlog >> j & 1)
            self.deficit[j] = deficit


class Source:
    def __init__(self, src, groups, variant):
        self.variant = variant
        self.src = src
        self.groups = groups
        self.ptr = (1 << len(groups)) - 1
        self.cand_q = Cand()

    def offer(self):
        normal = 0
        positive = 0
        ready = 0
        for g, group in enumerate(self.groups):
            if group.cand_q.valid:
                normal |= 1 << g
                if group.cand_q.positive:
                    positive |= 1 << g
                if group.cand_q.ready and self.variant == "ready":
                    ready |= 1 << g
        cand = Cand()
        if normal:
            first = rotate(positive or ready or normal, self.ptr)
            chosen = self.groups[index_of(first)].cand_q
            cand.valid = True
            cand.positive = positive != 0
            cand.slot = chosen.slot
            cand.cls = chosen.cls
            cand.count = chosen.count
            cand.alone = chosen.alone and normal == first
            self.ptr_d = above(first, len(self.groups))
        else:
            self.ptr_d = self.ptr
        self.cand_d = cand

    def update(self):
        self.cand_q = self.cand_d
        self.ptr = self.ptr_d


class Model:
    """One arbiter, its traffic given by a scenario."""

    def __init__(self, variant, scenario):
        self.variant = variant
        self.scenario = scenario
        self.src_weight = scenario.src_weight
        self.slot_weight = scenario.slot_weight
        self.count = [[[0] * NUM_CLASSES for _ in range(scenario.num_slots)]
                      for _ in range(NUM_SRCS)]
        self.sources = []
        for s in range(NUM_SRCS):
            indices = sorted({slot // GROUP_SLOTS for (src, slot) in scenario.slots if src == s})
            groups = [Group(s, g, scenario.slots) for g in indices]
            self.sources.append(Source(s, groups, variant))
        self.deficit = [0] * NUM_REQS
        self.ptr = (1 << NUM_REQS) - 1
        self.pick_q = Pick()
        self.history = [Pick(), Pick()]
        self.meter_q = METER_CAP
        self.capped_q = [False] * NUM_SRCS
        self.debt_low = [0] * NUM_SRCS

    def cycle(self, t, account):
        sc = self.scenario
        capped = [sc.capped(s, t) for s in range(NUM_SRCS)]

        # a0 and a1
        for source in self.sources:
            for group in source.groups:
                group.offer(self, not self.capped_q[source.src] or sc.cap_late)
            source.offer()

        # a2 meter and exact checks
        pick_q = self.pick_q
        meter_now = self.meter_q - (pick_q.cost if pick_q.valid else 0)
        gate = meter_now >= 1
        eligible = 0
        backlog = 0
        positive = 0
        for s, source in enumerate(self.sources):
            cand = source.cand_q
            if cand.valid:
                backlog |= 1 << s
                in_flight = sum(p.same_list(s, cand.slot, cand.cls)
                                for p in (pick_q, self.history[0], self.history[1]))
                if cand.count > in_flight and not capped[s] and gate:
                    eligible |= 1 << s
        ready = 0
        for i in range(NUM_REQS):
            if self.deficit[i] > 0:
                positive |= 1 << i
            weight = 1 if i == NUM_SRCS else self.src_weight[i]
            if self.deficit[i] + quantum(weight) > 0:
                ready |= 1 << i
        any_positive = eligible & positive
        held_back = backlog & positive
        do_refill = not any_positive and not held_back
        if any_positive:
            first = rotate(any_positive, self.ptr)
        elif eligible and self.variant == "highest":
            first = highest(eligible, self.deficit, self.ptr, NUM_REQS)
        elif eligible and self.variant == "ready" and do_refill and eligible & ready:
            first = rotate(eligible & ready, self.ptr)
        else:
            first = rotate(eligible, self.ptr) if eligible else 0

        pick = Pick()
        if eligible:
            s = index_of(first)
            cand = self.sources[s].cand_q
            pick.valid = True
            pick.src = s
            pick.slot = cand.slot
            pick.cls = cand.cls
            pick.cost = COST[cand.cls]
            pick.refill = not cand.positive
            pick.alone_slot = cand.alone
            alone = backlog == first
            for i in range(NUM_REQS):
                deficit = self.deficit[i]
                if i == s:
                    deficit = charge(self.variant, deficit, pick.cost, alone)
                if do_refill:
                    weight = 1 if i == NUM_SRCS else self.src_weight[i]
                    deficit = refill(deficit, weight, backlog >> i & 1)
                self.deficit[i] = deficit
            self.ptr = above(first, NUM_REQS)
            account.grant(t, pick)
        for s in range(NUM_SRCS):
            self.debt_low[s] = min(self.debt_low[s], self.deficit[s])

        # backlogged sources and slots for the owed share
        backlogged = []
        for s in range(NUM_SRCS):
            ready = [slot for (src, slot) in sc.slots if src == s
                     and any(self.count[s][slot][c] for c in range(NUM_CLASSES))]
            backlogged.append(ready if not capped[s] else [])
        account.owe(t, backlogged)

        # registers
        for source in self.sources:
            for group in source.groups:
                group.update(self, pick_q)
            source.update()
        if pick_q.valid:
            self.count[pick_q.src][pick_q.slot][pick_q.cls] -= 1
        for (s, slot), classes in sc.slots.items():
            for c in classes:
                if sc.active(s, slot, t):
                    self.count[s][slot][c] = max(self.count[s][slot][c], FLOOD_DEPTH)
        self.history = [pick_q, self.history[0]]
        self.pick_q = pick
        self.meter_q = min(meter_now + 1, METER_CAP)
        self.capped_q = capped


class Account:
    """Per-cycle MAC slots owed and received, by source and by slot."""

    def __init__(self, scenario, cycles):
        self.scenario = scenario
        self.src_owed = [[0.0] * cycles for _ in range(NUM_SRCS)]
        self.src_got = [[0] * cycles for _ in range(NUM_SRCS)]
        self.slot_owed = {key: [0.0] * cycles for key in scenario.slots}
        self.slot_got = {key: [0] * cycles for key in scenario.slots}
        self.backlogged = None

    def grant(self, t, pick):
        self.src_got[pick.src][t] += pick.cost
        self.slot_got[(pick.src, pick.slot)][t] += pick.cost
        ready = self.backlogged_prev[pick.src] if self.backlogged is not None else []
        total = sum(self.scenario.slot_weight.get((pick.src, slot), 1) for slot in ready)
        for slot in ready:
            weight = self.scenario.slot_weight.get((pick.src, slot), 1)
            self.slot_owed[(pick.src, slot)][t] += pick.cost * weight / total

    def owe(self, t, backlogged):
        weights = self.scenario.src_weight
        total = sum(weights[s] for s in range(NUM_SRCS) if backlogged[s])
        for s in range(NUM_SRCS):
            if backlogged[s] and total:
                self.src_owed[s][t] = weights[s] / total
        self.backlogged = backlogged
        self.backlogged_prev = backlogged


def lowest_window(owed, got, start, end):
    """Lowest received over owed among the windows inside [start, end)."""
    best = None
    prefix_owed = [0.0]
    prefix_got = [0]
    for t in range(start, end):
        prefix_owed.append(prefix_owed[-1] + owed[t])
        prefix_got.append(prefix_got[-1] + got[t])
    for k in range(0, end - start - WINDOW + 1, 10):
        due = prefix_owed[k + WINDOW] - prefix_owed[k]
        if due < 100:
            continue
        share = (prefix_got[k + WINDOW] - prefix_got[k]) / due
        if best is None or share < best:
            best = share
    return best


class Scenario:
    """Traffic of one case: slots with their classes, and when each is active or capped."""

    def __init__(self, name, text, cycles, src_weight, slots, slot_weight=None, active=None,
                 capped=None, cap_late=False, measure_from=0, slot_report=()):
        self.name = name
        self.text = text
        self.cycles = cycles
        self.src_weight = src_weight
        self.slots = slots
        self.num_slots = (max(slot for (_, slot) in slots) // GROUP_SLOTS + 1) * GROUP_SLOTS
        self.slot_weight = slot_weight or {}
        self._active = active or (lambda s, slot, t: True)
        self._capped = capped or (lambda s, t: False)
        self.cap_late = cap_late
        self.measure_from = measure_from
        self.slot_report = slot_report

    def active(self, s, slot, t):
        return self._active(s, slot, t)

    def capped(self, s, t):
        return self._capped(s, t)


WEIGHTS = [1, 1, 2, 1, 1]
LONE = 20000


def lone_then_all(s, slot, t):
    return s == 1 or t >= LONE


def cap_cycling(s, t):
    return s == 0 and t >= LONE and (t - LONE) % 80 < 40


def dry_and_return(s, slot, t):
    if s == 1:
        return not 20000 <= t < 25000
    if s == 2:
        return not 30000 <= t < 40000
    return True


def slot_lone(s, slot, t):
    return not (s == 1 and slot != 8 and t < LONE)


SCENARIOS = [
    Scenario("a", "port 1 sends partial writes alone for 20,000 cycles, then every source "
             "backlogged, port 0 flooding partial writes",
             60000, WEIGHTS,
             {(0, 0): [PARTIAL], (1, 8): [PARTIAL], (2, 16): [READ], (3, 24): [READ],
              (4, 32): [READ]},
             active=lone_then_all, measure_from=LONE),
    Scenario("b", "as (a), with port 0 capped for 40 cycles of every 80 after the lone phase",
             60000, WEIGHTS,
             {(0, 0): [PARTIAL], (1, 8): [PARTIAL], (2, 16): [READ], (3, 24): [READ],
              (4, 32): [READ]},
             active=lone_then_all, capped=cap_cycling, measure_from=LONE),
    Scenario("b2", "as (b), with the cap seen only by the exact check of a2, so that port 0 "
             "holds the refill back while it is capped",
             60000, WEIGHTS,
             {(0, 0): [PARTIAL], (1, 8): [PARTIAL], (2, 16): [READ], (3, 24): [READ],
              (4, 32): [READ]},
             active=lone_then_all, capped=cap_cycling, cap_late=True, measure_from=LONE),
    Scenario("c", "every source backlogged from the start with mixed reads and partial writes",
             60000, WEIGHTS,
             {(0, 0): [PARTIAL], (1, 8): [READ, PARTIAL], (2, 16): [READ], (2, 17): [PARTIAL],
              (3, 24): [PARTIAL], (3, 25): [READ], (4, 32): [READ]},
             slot_weight={(2, 17): 2}),
    Scenario("c2", "two sources of weight 1 backlogged, port 0 partial writes, port 1 reads",
             40000, [1, 1, 1, 1, 1],
             {(0, 0): [PARTIAL], (1, 8): [READ]}),
    Scenario("d", "as (c), port 1 dry from cycle 20,000 to 25,000 and port 2 dry from "
             "30,000 to 40,000",
             60000, WEIGHTS,
             {(0, 0): [PARTIAL], (1, 8): [READ, PARTIAL], (2, 16): [READ], (2, 17): [PARTIAL],
              (3, 24): [PARTIAL], (3, 25): [READ], (4, 32): [READ]},
             slot_weight={(2, 17): 2}, active=dry_and_return),
    Scenario("e", "slot level, port 1 slot 8 (weight 1) sends partial writes as the only slot "
             "of its port for 20,000 cycles, then slots 9, 10 (weight 2) and 17 send reads, "
             "every other source backlogged",
             60000, WEIGHTS,
             {(0, 0): [PARTIAL], (1, 8): [PARTIAL], (1, 9): [READ], (1, 10): [READ],
              (1, 17): [READ], (2, 16): [READ], (3, 24): [READ], (4, 32): [READ]},
             slot_weight={(1, 10): 2}, active=slot_lone, measure_from=LONE,
             slot_report=[(1, 8), (1, 9), (1, 10), (1, 17)]),
]


def run(variant, scenario):
    model = Model(variant, scenario)
    account = Account(scenario, scenario.cycles)
    for t in range(scenario.cycles):
        model.cycle(t, account)
    result = {}
    for s in range(NUM_SRCS):
        result[("src", s)] = lowest_window(account.src_owed[s], account.src_got[s], 0,
                                           scenario.cycles)
        result[("next", s)] = None
        start = scenario.measure_from
        if start and start + WINDOW <= scenario.cycles:
            due = sum(account.src_owed[s][start:start + WINDOW])
            result[("next", s)] = sum(account.src_got[s][start:start + WINDOW]) / due if due else None
        result[("debt", s)] = model.debt_low[s]
    for key in scenario.slot_report:
        result[("slot", key)] = lowest_window(account.slot_owed[key], account.slot_got[key], 0,
                                              scenario.cycles)
    return result


def fmt(value):
    return "   -  " if value is None else f"{value:6.3f}"


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--variant", action="append", choices=VARIANTS,
                        help="arbiter variant, repeatable (default: all)")
    parser.add_argument("--case", action="append", help="case name, repeatable (default: all)")
    args = parser.parse_args()
    variants = args.variant or list(VARIANTS)
    cases = [sc for sc in SCENARIOS if not args.case or sc.name in args.case]
    for sc in cases:
        print(f"case {sc.name}: {sc.text}")
        print("  variant   lowest share, ports 0 to 3 and maint   port 1 after lone phase"
              "   lowest deficit, ports 0 to 3 and maint")
        for variant in variants:
            result = run(variant, sc)
            shares = " ".join(fmt(result[("src", s)]) for s in range(NUM_SRCS))
            debts = " ".join(f"{result[('debt', s)]:5d}" for s in range(NUM_SRCS))
            print(f"  {variant:8s}  {shares}     {fmt(result[('next', 1)])}"
                  f"                  {debts}")
            if sc.slot_report:
                slots = " ".join(f"{slot}:{fmt(result[('slot', (s, slot))])}"
                                 for (s, slot) in sc.slot_report)
                print(f"            lowest slot share in port 1  {slots}")
    return 0


if __name__ == "__main__":
    sys.exit(main())

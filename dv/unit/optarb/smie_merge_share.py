#!/usr/bin/env python3
"""Cycle model of the merge lanes, ready lists, credits and arbiter, and the rates they give.

Requests of every case name distinct lines, so the model has no hazard links, and it
leaves out ID links, the wake stages, the write queue credits and the downstream limits.
The arbiter follows the design text: a0 and a1 registered candidates with slot tiers, a2
exact checks and a five-way deficit round robin. Memory latency is drawn per request.
"""

import argparse
import random
import sys
from collections import deque

NUM_PORTS = 4
NUM_SRCS = 5
MAINT = 4
GROUP_SLOTS = 8
NUM_OPS = 256
RD_TRK = 32
WR_TRK = 16
INIT_LIMIT = 48
METER_CAP = 2
SAT_COUNT = 7
WINDOW = 10000

READ, WRITE, PARTIAL = 0, 1, 2
COST = {READ: 1, WRITE: 1, PARTIAL: 2}
GRANT_TO_FIFO = 13
MAC_DEPTH = 21
WTAG_OUT_DEPTH = 3


class Variant:
    def __init__(self, name, lanes, credits, shared_refusal, late_tier):
        self.name = name
        self.lanes = lanes
        self.credits = credits
        self.shared_refusal = shared_refusal
        self.late_tier = late_tier


VARIANTS = {
    "current": Variant("current", 1, 16, False, False),
    "credit32": Variant("credit32", 1, 32, False, False),
    "new": Variant("new", 2, 32, True, True),
}


def quantum(weight):
    return max(weight, 1)


def refill(deficit, weight, backlog):
    total = deficit + quantum(weight)
    if not backlog:
        return min(total, 0)
    return quantum(weight) if deficit > 0 else total


def rotate(items, ptr, size):
    """First of items at or after ptr, in round-robin order."""
    for k in range(size):
        i = (ptr + k) % size
        if i in items:
            return i
    return None


class Req:
    __slots__ = ("src", "slot", "cls", "time", "order", "init")

    def __init__(self, src, slot, cls, time, order, init=False):
        self.src = src
        self.slot = slot
        self.cls = cls
        self.time = time
        self.order = order
        self.init = init


class Case:
    def __init__(self, name, text, cycles, weights, streams, unusable=(), caps=None,
                 latency=(4, 8), init=None, seed=1):
        self.name = name
        self.text = text
        self.cycles = cycles
        self.weights = weights
        self.streams = streams
        self.unusable = set(unusable)
        self.caps = caps or {}
        self.latency = latency
        self.init = init
        self.seed = seed


class Cand:
    __slots__ = ("valid", "src", "slot", "cls", "refuse", "late", "positive", "ready",
                 "alone", "count")

    def __init__(self):
        self.valid = False
        self.late = False
        self.refuse = False
        self.positive = False
        self.ready = False
        self.alone = False


class Model:
    def __init__(self, case, variant):
        self.case = case
        self.var = variant
        self.rng = random.Random(case.seed)
        self.t = 0
        self.queue = [deque() for _ in range(NUM_SRCS)]
        self.order = 0
        self.rd_free = [RD_TRK] * NUM_PORTS
        self.wr_free = [WR_TRK] * NUM_PORTS
        self.init_left = 0
        self.init_flight = 0
        self.init_start = None
        self.init_end = None
        self.live = 0
        self.stage = []
        self.lists = {}
        self.count_q = {}
        self.deficit = [0] * NUM_SRCS
        self.ptr = 0
        self.slot_deficit = {}
        self.slot_ptr = {}
        self.group_ptr = [0] * NUM_SRCS
        self.turn = {}
        self.group_q = {}
        self.source_q = [Cand() for _ in range(NUM_SRCS)]
        self.pick_q = None
        self.history = [None, None]
        self.meter = METER_CAP
        self.credit = {"ar": variant.credits, "wtag": variant.credits}
        self.credit_room_q = {"ar": True, "wtag": True}
        self.outstanding = {}
        self.cap_room_q = {}
        self.events = {}
        self.ar_fifo = deque()
        self.wtag_fifo = deque()
        self.wtag_out = deque()
        self.rline = deque()
        self.merge_q = deque()
        self.mac_out = {}
        self.got = [[0] * case.cycles for _ in range(NUM_SRCS)]
        self.owed = [[0.0] * case.cycles for _ in range(NUM_SRCS)]
        self.room_cycles = [0] * NUM_SRCS
        self.picks = 0
        self.refusals = 0
        self.merges = [0] * NUM_SRCS
        self.lines = 0
        self.reads_dn = 0
        self.writes_done = [0] * NUM_SRCS
        self.accepted = [deque() for _ in range(NUM_SRCS)]

    def at(self, when, action):
        self.events.setdefault(when, []).append(action)

    # arrivals at the ports and the maintenance source
    def arrive(self):
        t = self.t
        case = self.case
        for p in range(NUM_PORTS):
            new = []
            for slot, cls in case.streams.get(p, []):
                if cls == READ and self.rd_free[p] and not any(r.cls == READ for r in new):
                    self.rd_free[p] -= 1
                    new.append(Req(p, slot, cls, t, 1))
                elif cls != READ and self.wr_free[p] and not any(r.cls != READ for r in new):
                    self.wr_free[p] -= 1
                    new.append(Req(p, slot, cls, t, 0))
            for req in sorted(new, key=lambda r: r.order):
                self.queue[p].append(req)
                self.accepted[p].append(req)
        if case.init and t == case.init[0]:
            self.init_left = case.init[1]
            self.init_start = t
        if self.init_left and self.init_flight < INIT_LIMIT and not self.queue[MAINT]:
            self.init_left -= 1
            self.init_flight += 1
            req = Req(MAINT, case.init[2], WRITE, t, 0, init=True)
            self.queue[MAINT].append(req)
            self.accepted[MAINT].append(req)

    def visible(self, req):
        delay = 1 if req.src == MAINT else 2
        return req.time + delay <= self.t

    # merge lanes, two stages to the append
    def merge(self):
        heads = [q[0] if q and self.visible(q[0]) else None for q in self.queue]
        key = lambda r: (r.time, r.src, r.order)
        ready = sorted((r for r in heads if r), key=key)
        taken = []
        if ready and self.live < NUM_OPS:
            first = ready[0]
            taken.append(first)
            if self.var.lanes == 2 and len(ready) > 1 and self.live + 1 < NUM_OPS:
                second = ready[1]
                own = self.queue[first.src]
                following = own[1] if len(own) > 1 else None
                if following is None or key(second) < key(following):
                    taken.append(second)
        for req in taken:
            self.queue[req.src].popleft()
            self.live += 1
            self.merges[req.src] += 1
            self.at(self.t + 2, lambda r=req: self.append(r))

    def append(self, req):
        self.lists.setdefault((req.src, req.slot, req.cls), deque()).append(req)

    def counts(self):
        return {k: len(v) for k, v in self.lists.items()}

    # a0, one candidate per group
    def offer_group(self, src, group, counts):
        case = self.case
        var = self.var
        slots = sorted({s for (x, s, c) in counts if x == src and s // GROUP_SLOTS == group})
        leaves = {}
        for slot in slots:
            classes = [c for c in range(3) if counts.get((src, slot, c), 0)]
            if not classes:
                continue
            usable = slot not in case.unusable
            room = [c for c in classes if self.room_q(src, slot, c)]
            turn = self.turn.get((src, slot), 0)
            if not usable:
                kind = "refuse"
                pool = classes
            elif room:
                kind = "normal"
                pool = room
            elif var.late_tier:
                kind = "late"
                pool = classes
            else:
                continue
            cls = min(pool, key=lambda c: (c - turn) % 3)
            leaves[slot] = (kind, cls)
        cand = Cand()
        if not leaves:
            return cand
        key = (src, group)
        ptr = self.slot_ptr.get(key, 0)

        def deficit_of(slot):
            return self.slot_deficit.get((src, slot), 0)

        offered = {s for s, (k, _) in leaves.items() if k != "late"}
        normal = {s for s, (k, _) in leaves.items() if k == "normal"}
        refuse = {s for s, (k, _) in leaves.items() if k == "refuse"}
        if var.shared_refusal:
            tiered = offered
        else:
            tiered = normal
        positive = {s for s in tiered if deficit_of(s) > 0}
        readyset = {s for s in tiered if deficit_of(s) + 1 > 0}
        if refuse and not var.shared_refusal:
            pool = refuse
        elif positive:
            pool = positive
        elif readyset:
            pool = readyset
        elif tiered:
            pool = tiered
        else:
            pool = set(leaves)
        index = rotate({s % GROUP_SLOTS for s in pool}, ptr, GROUP_SLOTS)
        slot = group * GROUP_SLOTS + index
        self.slot_ptr[key] = (index + 1) % GROUP_SLOTS
        kind, cls = leaves[slot]
        cand.valid = True
        cand.src = src
        cand.slot = slot
        cand.cls = cls
        cand.refuse = kind == "refuse"
        cand.late = kind == "late"
        cand.positive = bool(positive)
        cand.ready = bool(readyset)
        cand.alone = len(tiered) <= 1
        cand.count = min(counts[(src, slot, cls)], SAT_COUNT)
        return cand

    def room_q(self, src, slot, cls):
        if src != MAINT and not self.cap_room_q.get((slot, cls == READ), True):
            return False
        return all(self.credit_room_q[c] for c in self.credits_of(cls))

    @staticmethod
    def credits_of(cls):
        return ("ar",) if cls in (READ, PARTIAL) else ("wtag",)

    # a1, one candidate per source
    def offer_source(self, src):
        cands = [(g, c) for (s, g), c in self.group_q.items() if s == src and c.valid]
        out = Cand()
        if not cands:
            return out
        var = self.var
        if not var.shared_refusal and any(c.refuse for _, c in cands):
            pool = [g for g, c in cands if c.refuse]
        else:
            early = [(g, c) for g, c in cands if not c.late]
            pool = [g for g, c in early if c.positive] or [g for g, c in early if c.ready] \
                or [g for g, c in early] or [g for g, c in cands]
        g = rotate(set(pool), self.group_ptr[src], 64 // GROUP_SLOTS)
        self.group_ptr[src] = (g + 1) % (64 // GROUP_SLOTS)
        chosen = dict(cands)[g]
        for field in Cand.__slots__:
            setattr(out, field, getattr(chosen, field))
        out.positive = any(c.positive for _, c in cands)
        out.alone = chosen.alone and len([1 for _, c in cands if not c.late]) <= 1
        return out

    def cap_ok(self, slot, cls, src):
        if src == MAINT:
            return True
        cap = self.case.caps.get(slot)
        if cap is None:
            return True
        held = self.outstanding.get((slot, cls == READ), 0)
        p = self.pick_q
        if p and not p[4] and p[0] != MAINT and p[1] == slot and (p[2] == READ) == (cls == READ):
            held += 1
        return held < cap

    def credit_ok(self, cls):
        p = self.pick_q
        for c in self.credits_of(cls):
            taken = 1 if p and not p[4] and c in self.credits_of(p[2]) and not p[5] else 0
            if self.credit[c] <= taken:
                return False
        return True

    # a2, exact checks and the deficit round robin
    def pick(self):
        p = self.pick_q
        meter_now = self.meter - (COST[p[2]] if p and not p[4] else 0)
        eligible = set()
        backlog = set()
        for s in range(NUM_SRCS):
            cand = self.source_q[s]
            if not cand.valid:
                continue
            flight = sum(1 for h in (p, *self.history)
                         if h and (h[0], h[1], h[2]) == (s, cand.slot, cand.cls))
            ok = cand.count > flight
            if ok and not cand.refuse:
                ok = meter_now >= 1 and self.cap_ok(cand.slot, cand.cls, s) \
                    and self.credit_ok(cand.cls)
            if ok:
                eligible.add(s)
            if ok or not cand.late:
                backlog.add(s)
        self.meter = min(meter_now + 1, METER_CAP)
        if not eligible:
            return None
        w = self.case.weights
        positive = {s for s in eligible if self.deficit[s] > 0}
        held = {s for s in backlog if self.deficit[s] > 0}
        do_refill = not positive and not held
        if positive:
            first = rotate(positive, self.ptr, NUM_SRCS)
        elif do_refill:
            after = {s for s in eligible if self.deficit[s] + quantum(w[s]) > 0}
            first = rotate(after or eligible, self.ptr, NUM_SRCS)
        else:
            first = rotate(eligible, self.ptr, NUM_SRCS)
        cand = self.source_q[first]
        cost = 1 if cand.refuse else COST[cand.cls]
        alone = backlog == {first}
        for s in range(NUM_SRCS):
            d = self.deficit[s]
            if s == first and d > -256:
                charged = d - cost
                d = min(d, 0) if alone and charged < 0 else charged
            if do_refill:
                d = refill(d, w[s], s in backlog)
            self.deficit[s] = d
        self.ptr = (first + 1) % NUM_SRCS
        return (first, cand.slot, cand.cls, cand.positive, cand.refuse,
                self.source_q[first].alone)

    def charge_slot(self, p):
        src, slot, cls, positive, refuse, alone = p
        if refuse and not self.var.shared_refusal:
            return
        cost = 1 if refuse else COST[cls]
        key = (src, slot)
        d = self.slot_deficit.get(key, 0)
        charged = d - cost
        self.slot_deficit[key] = min(d, 0) if alone and charged < 0 else charged
        self.turn[key] = (cls + 1) % 3
        if not positive:
            slots = {s for (x, s, c), q in self.lists.items() if x == src and q}
            for (x, s) in list(self.slot_deficit):
                if x == src:
                    self.slot_deficit[(x, s)] = refill(self.slot_deficit[(x, s)], 1, s in slots)

    # from the pick to the answer
    def grant(self, p):
        src, slot, cls, _, refuse, _ = p
        req = self.lists[(src, slot, cls)].popleft()
        t = self.t
        self.picks += 1
        if refuse:
            self.refusals += 1
            self.at(t + 3, lambda: self.free_entry())
            self.at(t + 6, lambda: self.answer(req, counted=False))
            return
        self.got[src][t] += COST[cls]
        if src != MAINT and slot in self.case.caps:
            key = (slot, cls == READ)
            self.outstanding[key] = self.outstanding.get(key, 0) + 1
        for c in self.credits_of(cls):
            self.credit[c] -= 1
        if cls in (READ, PARTIAL):
            self.at(t + GRANT_TO_FIFO, lambda: self.ar_fifo.append(req))
        else:
            self.at(t + GRANT_TO_FIFO, lambda: self.wtag_fifo.append(req))

    def free_entry(self):
        self.live -= 1

    def answer(self, req, counted=True):
        if req.init:
            self.init_flight -= 1
            if self.init_left == 0 and self.init_flight == 0 and self.init_end is None:
                self.init_end = self.t
            return
        if counted and req.slot in self.case.caps:
            key = (req.slot, req.cls == READ)
            self.outstanding[key] -= 1
        if req.cls == READ:
            self.rd_free[req.src] += 1
        else:
            self.wr_free[req.src] += 1
            self.writes_done[req.src] += 1

    def backend(self):
        t = self.t
        lo, hi = self.case.latency
        if self.ar_fifo:
            req = self.ar_fifo.popleft()
            self.reads_dn += 1
            self.at(t + 4, lambda: self.credit_back("ar"))
            self.at(t + 1 + self.rng.randint(lo, hi), lambda r=req: self.rline.append(r))
        merge_read = t in self.mac_out and self.mac_out[t][1] == "verify"
        if self.wtag_fifo and len(self.wtag_out) < WTAG_OUT_DEPTH:
            head = self.wtag_fifo[0]
            if head.init or not merge_read:
                self.wtag_fifo.popleft()
                self.at(t + 4, lambda: self.credit_back("wtag"))
                self.at(t + 1, lambda r=head: self.wtag_out.append(r))
        if self.merge_q:
            self.mac_in(self.merge_q.popleft(), "merged")
        elif self.rline:
            req = self.rline.popleft()
            self.mac_in(req, "verify" if req.cls == PARTIAL else "read")
        elif self.wtag_out:
            self.mac_in(self.wtag_out.popleft(), "write")
        out = self.mac_out.pop(t, None)
        if out:
            req, kind = out
            self.lines += 1
            if kind == "verify":
                self.at(t + 2, lambda r=req: self.merge_q.append(r))
                return
            self.at(t + 1, lambda: self.free_entry())
            if req.init:
                self.at(t + 3 + self.rng.randint(lo, hi), lambda r=req: self.answer(r))
            else:
                self.at(t + 3, lambda r=req: self.answer(r))

    def mac_in(self, req, kind):
        self.mac_out[self.t + MAC_DEPTH] = (req, kind)

    def credit_back(self, name):
        self.credit[name] += 1

    def owe(self):
        t = self.t
        w = self.case.weights
        backlogged = []
        for s in range(NUM_SRCS):
            waiting = [r for r in self.accepted[s] if r.time + 7 <= t]
            keep = False
            for r in waiting:
                if r.slot in self.case.unusable or s == MAINT or self.cap_ok(r.slot, r.cls, s):
                    keep = True
                    break
            if keep:
                backlogged.append(s)
                self.room_cycles[s] += 1
        total = sum(w[s] for s in backlogged)
        for s in backlogged:
            self.owed[s][t] = w[s] / total

    def cycle(self):
        t = self.t
        for action in self.events.pop(t, []):
            action()
        self.arrive()
        self.owe()
        counts = self.counts()

        pick = self.pick()
        groups = {(s, slot // GROUP_SLOTS) for (s, slot, c) in counts}
        new_groups = {key: self.offer_group(key[0], key[1], counts) for key in groups}
        new_sources = [self.offer_source(s) for s in range(NUM_SRCS)]

        rooms = {}
        for (s, slot, c) in counts:
            if s != MAINT:
                rooms[(slot, c == READ)] = self.cap_ok(slot, c, s)
        credit_room = {"ar": self.credit_ok(READ), "wtag": self.credit_ok(WRITE)}

        self.merge()
        self.backend()
        if self.pick_q:
            self.charge_slot(self.pick_q)
            self.grant(self.pick_q)
            req = self.pick_q
            for q in (self.accepted[req[0]],):
                for r in q:
                    if r.slot == req[1] and r.cls == req[2]:
                        q.remove(r)
                        break
        self.history = [self.pick_q, self.history[0]]
        self.pick_q = pick
        self.group_q = new_groups
        self.source_q = new_sources
        self.cap_room_q.update(rooms)
        self.credit_room_q = credit_room
        self.t += 1

    def run(self):
        for _ in range(self.case.cycles):
            self.cycle()
        return self

    def lowest_share(self, s):
        owed = self.owed[s]
        got = self.got[s]
        n = len(owed)
        if n <= WINDOW:
            due = sum(owed)
            return sum(got) / due if due else None
        po = [0.0]
        pg = [0]
        for k in range(n):
            po.append(po[-1] + owed[k])
            pg.append(pg[-1] + got[k])
        best = None
        for k in range(0, n - WINDOW + 1, 50):
            due = po[k + WINDOW] - po[k]
            if due > 100:
                share = (pg[k + WINDOW] - pg[k]) / due
                best = share if best is None else min(best, share)
        return best


def fmt(x):
    return "  -  " if x is None else f"{x:5.3f}"


def rate(model, s, start):
    n = len(model.got[s]) - start
    return sum(model.got[s][start:]) / n


CASES = [
    Case("2r", "reads alone, four ports, weights 1", 5000, [1, 1, 1, 1, 1],
         {p: [(1 + p, READ)] for p in range(4)}),
    Case("2w", "full writes alone, four ports, weights 1", 5000, [1, 1, 1, 1, 1],
         {p: [(1 + p, WRITE)] for p in range(4)}),
    Case("2x", "reads alone, port weights 1, 1, 1, 4", 24000, [1, 1, 1, 4, 1],
         {p: [(1 + p, READ)] for p in range(4)}),
    Case("3", "port 0 reads an unbound slot, ports 1 to 3 read, weights 1, 1, 2, 1", 24000,
         [1, 1, 2, 1, 1], {0: [(60, READ)], 1: [(6, READ)], 2: [(7, READ)], 3: [(8, READ)]},
         unusable=[60], latency=(8, 16)),
    Case("4", "port 0 partial writes, ports 1 to 3 reads, init of 1,500 lines at weight 4",
         12000, [1, 1, 1, 1, 4],
         {0: [(50, PARTIAL)], 1: [(51, READ)], 2: [(52, READ)], 3: [(53, READ)]},
         latency=(8, 16), init=(2000, 1500, 54)),
    Case("5", "port 0 reads an unbound slot and writes slot 12, ports 1 to 3 read", 3000,
         [1, 1, 1, 1, 1],
         {0: [(61, READ), (12, WRITE)], 1: [(13, READ)], 2: [(14, READ)], 3: [(15, READ)]},
         unusable=[61], latency=(8, 16)),
    Case("6", "port 0 partial writes, port 1 reads with max_rd 4, ports 2 and 3 read", 24000,
         [1, 1, 1, 1, 1],
         {0: [(20, PARTIAL)], 1: [(28, READ)], 2: [(36, READ)], 3: [(44, READ)]},
         caps={28: 4}, latency=(8, 16)),
]


def report(case, model):
    v = model.var.name
    n = case.cycles
    if case.name in ("2r", "2w"):
        per = [rate(model, s, 1000) for s in range(4)]
        print(f"  {v:9s} lines per cycle {sum(per):.3f}, per port "
              + " ".join(f"{x:.3f}" for x in per))
    elif case.name == "2x":
        per = [rate(model, s, 1000) for s in range(4)]
        print(f"  {v:9s} slots per cycle " + " ".join(f"{x:.3f}" for x in per)
              + ", lowest share " + " ".join(fmt(model.lowest_share(s)) for s in range(4)))
    elif case.name == "3":
        per = [rate(model, s, 1000) for s in range(4)]
        print(f"  {v:9s} slots per cycle " + " ".join(f"{x:.3f}" for x in per[1:])
              + f", refusals {model.refusals / model.picks:.3f} of picks"
              + f", merges in 2,000 cycles {2000 * model.merges[0] / n:.0f} (port 0) "
              + f"{2000 * model.merges[1] / n:.0f} (port 1)"
              + ", lowest share " + " ".join(fmt(model.lowest_share(s)) for s in range(1, 4)))
    elif case.name == "4":
        if model.init_end is None:
            print(f"  {v:9s} job not done")
        else:
            span = model.init_end - model.init_start
            print(f"  {v:9s} init lines per cycle {case.init[1] / span:.3f}")
    elif case.name == "5":
        print(f"  {v:9s} port 0 writes answered {model.writes_done[0]}"
              f" ({model.writes_done[0] / n:.3f} per cycle), refusals {model.refusals}")
    elif case.name == "6":
        print(f"  {v:9s} lowest share " + " ".join(fmt(model.lowest_share(s)) for s in range(4))
              + f", port 1 slots per cycle {rate(model, 1, 1000):.3f}")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--case", action="append", help="case name, repeatable")
    parser.add_argument("--variant", action="append", choices=list(VARIANTS))
    args = parser.parse_args()
    for case in CASES:
        if args.case and case.name not in args.case:
            continue
        print(f"case {case.name}: {case.text}")
        for name in args.variant or list(VARIANTS):
            report(case, Model(case, VARIANTS[name]).run())
    return 0


if __name__ == "__main__":
    sys.exit(main())

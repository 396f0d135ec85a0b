# ============================================================================
# stimulus.py : random rules, command batches and matching headers
# ============================================================================

import ipaddress

from env import headers
from env.commands import (
    DEFAULT_RULE, GANG_TILES, PORT_MAX, PROFILE_IPV4, PROFILE_IPV6, SLOTS,
    TCAM_RULE_BASE, Rule, add_boundary_image, commit_image, counters_image,
    delete_image, insert_image, modify_image, profile_image, remove_boundary_image)
from env.model import LIVE, Model

PORT_POOL = (20, 21, 22, 31, 80, 81, 443, 444, 1024, 5000, 8080, 8081, 30000, 49152)
PROTOCOLS = (6, 17, 1, 58, 0, 47)


def _prefix_rule_field(rng, width, bias_value=None):
    length = rng.choice((0, 0, 1, 2, 4, 8, 8, 12, 16, 24, width))
    value = rng.getrandbits(width) if bias_value is None else bias_value
    mask = ((1 << length) - 1) << (width - length) if length else 0
    return value & mask, mask


def _port_range(rng, bank, field_index, allow_off=False):
    points = bank.boundaries[field_index]
    edges = [0] + points + [PORT_MAX + 1]
    if rng.random() < 0.4 or len(edges) < 3:
        return 0, PORT_MAX
    start = rng.randrange(len(edges) - 1)
    stop = rng.randrange(start + 1, len(edges))
    lo, hi = edges[start], edges[stop] - 1
    if allow_off and rng.random() < 0.05:
        hi = max(lo, hi - 1)
    return lo, hi


def random_tile_rule(rng, bank, ipv6=False, allow_off=False, address_pool=None):
    width = 128 if ipv6 else 32
    seed_value = rng.choice(address_pool) if address_pool else None
    protocol = (0, 0) if rng.random() < 0.5 else (rng.choice(PROTOCOLS), 0xFF)
    meta = (0, 0)
    if rng.random() < 0.2:
        meta = (rng.randrange(64) << 10, 0x3F << 10)
    elif rng.random() < 0.1:
        meta = (rng.randrange(32), 0x1F)
    return Rule(priority=rng.randrange(1 << 14) if rng.random() < 0.5 else rng.randrange(16),
                action=rng.getrandbits(32), ipv6=ipv6,
                src_addr=_prefix_rule_field(rng, width, seed_value),
                dst_addr=_prefix_rule_field(rng, width),
                src_port=_port_range(rng, bank, 0, allow_off),
                dst_port=_port_range(rng, bank, 1, allow_off),
                protocol=protocol, meta=meta)


def random_tcam_rule(rng, ipv6=False, address_pool=None):
    width = 128 if ipv6 else 32
    seed_value = rng.choice(address_pool) if address_pool else None

    def ternary(bits):
        mask = rng.choice((0, 0, (1 << bits) - 1, rng.getrandbits(bits)))
        return rng.getrandbits(bits) & mask, mask

    return Rule(priority=rng.randrange(16) if rng.random() < 0.5 else rng.randrange(1 << 14),
                action=rng.getrandbits(32), ipv6=ipv6,
                src_addr=_prefix_rule_field(rng, width, seed_value),
                dst_addr=_prefix_rule_field(rng, width),
                src_port=ternary(16), dst_port=ternary(16),
                protocol=(rng.choice(PROTOCOLS), 0xFF) if rng.random() < 0.5 else (0, 0),
                meta=(0, 0))


# ============================================================================
# Headers aimed at rules
# ============================================================================

def _pick_in(rng, field_value, width):
    value, mask = field_value
    return (value & mask) | (rng.getrandbits(width) & ~mask & ((1 << width) - 1))


def _pick_port(rng, port_field, tcam):
    if tcam:
        return _pick_in(rng, port_field, 16)
    lo, hi = port_field
    return rng.choice((lo, hi, rng.randint(lo, hi)))


def header_for_rule(rng, rule, tcam=False, in_port=None):
    """A header slice that the rule matches, when the rule allows one."""
    width = 128 if rule.ipv6 else 32
    src = _pick_in(rng, rule.src_addr, width)
    dst = _pick_in(rng, rule.dst_addr, width)
    protocol_value, protocol_mask = rule.protocol
    if protocol_mask == 0xFF:
        protocol = protocol_value
    else:
        protocol = rng.choice((6, 17))
    meta_value, meta_mask = rule.meta
    dscp = ((meta_value >> 10) & 0x3F) if meta_mask & (0x3F << 10) else rng.randrange(64)
    if in_port is None:
        in_port = (meta_value & 0x1F) if meta_mask & 0x1F else rng.randrange(32)
    sport = _pick_port(rng, rule.src_port, tcam)
    dport = _pick_port(rng, rule.dst_port, tcam)
    kind = {6: "tcp", 17: "udp"}.get(protocol, "other")
    if protocol == 1 and not rule.ipv6:
        kind = "icmp"
    if protocol == 58 and rule.ipv6:
        kind = "icmpv6"
    args = dict(l4=kind, protocol=None if kind != "other" else protocol, dscp=dscp,
                in_port=in_port, name="aimed")
    if kind in ("tcp", "udp"):
        args.update(sport=sport, dport=dport)
        if kind == "tcp":
            args["tcp_flags"] = rng.choice((0x02, 0x10, 0x12))
    elif kind in ("icmp", "icmpv6"):
        args.update(icmp_type=sport & 0xFF, icmp_code=dport & 0xFF)
    if rule.ipv6:
        return headers.ipv6(src=str(ipaddress.IPv6Address(src)),
                            dst=str(ipaddress.IPv6Address(dst)), **args)
    return headers.ipv4(src=str(ipaddress.IPv4Address(src)),
                        dst=str(ipaddress.IPv4Address(dst)), **args)


def aimed_headers(rng, model, count, random_share=0.3):
    """Headers at live rules of the model's shadow bank, mixed with random ones."""
    rules = []
    for tile, records in enumerate(model.shadow.slots):
        for record in records:
            if record.state == LIVE:
                rules.append((record.rule, False))
    for record in model.shadow.tcam:
        if record.state == LIVE:
            rules.append((record.rule, True))
    out = []
    for _ in range(count):
        if not rules or rng.random() < random_share:
            out.append(headers.random_header(rng))
        else:
            rule, tcam = rng.choice(rules)
            out.append(header_for_rule(rng, rule, tcam))
    return out


# ============================================================================
# Command batches
# ============================================================================

class BatchPlanner:
    """Draws command batches that make sense against a planning model."""

    def __init__(self, rng, num_tiles, tcam_entries, ipv6_gangs=False):
        self.rng = rng
        self.model = Model(num_tiles, tcam_entries)
        self.num_tiles = num_tiles
        self.tcam_entries = tcam_entries
        self.ipv6_gangs = ipv6_gangs
        self.v4_pool = [rng.getrandbits(32) for _ in range(6)]
        self.v6_pool = [rng.getrandbits(128) for _ in range(6)]

    def apply(self, image):
        self.model.execute(image)
        return image

    def _tile_rule_id(self):
        shadow = self.model.shadow
        tiles = [t for t in range(self.num_tiles)
                 if shadow.profiles[t] == PROFILE_IPV4 or
                 (shadow.profiles[t] == PROFILE_IPV6 and t % GANG_TILES == 0)]
        if not tiles:
            return None, False
        tile = self.rng.choice(tiles)
        slot = self.rng.choice((self.rng.randrange(SLOTS), self.rng.randrange(8)))
        return SLOTS * tile + slot, shadow.profiles[tile] == PROFILE_IPV6

    def live_ids(self):
        ids = []
        for tile, records in enumerate(self.model.shadow.slots):
            ids += [SLOTS * tile + slot for slot, record in enumerate(records)
                    if record.state != "free"]
        ids += [TCAM_RULE_BASE + entry for entry, record in enumerate(self.model.shadow.tcam)
                if record.state == LIVE]
        return ids

    def command(self):
        rng = self.rng
        roll = rng.random()
        shadow = self.model.shadow
        if roll < 0.45:
            rule_id, ipv6 = self._tile_rule_id()
            if rule_id is None:
                return self.apply(commit_image())
            pool = self.v6_pool if ipv6 else self.v4_pool
            rule = random_tile_rule(rng, shadow, ipv6, allow_off=True, address_pool=pool)
            return self.apply(insert_image(rule_id, rule))
        if roll < 0.55:
            entry = rng.randrange(self.tcam_entries)
            ipv6 = rng.random() < 0.4
            pool = self.v6_pool if ipv6 else self.v4_pool
            rule = random_tcam_rule(rng, ipv6, address_pool=pool)
            return self.apply(insert_image(TCAM_RULE_BASE + entry, rule))
        if roll < 0.70:
            ids = self.live_ids()
            rule_id = rng.choice(ids) if ids and rng.random() < 0.9 else rng.randrange(16)
            return self.apply(delete_image(rule_id))
        if roll < 0.77:
            ids = self.live_ids() + [DEFAULT_RULE]
            return self.apply(modify_image(rng.choice(ids), rng.getrandbits(32)))
        if roll < 0.85:
            field_dst = rng.random() < 0.5
            value = rng.choice(PORT_POOL + (rng.randrange(1, 65536),))
            return self.apply(add_boundary_image(value, field_dst))
        if roll < 0.89:
            field_dst = rng.random() < 0.5
            points = shadow.boundaries[int(field_dst)]
            value = rng.choice(points) if points else rng.randrange(1, 65536)
            return self.apply(remove_boundary_image(value, field_dst))
        if roll < 0.95:
            ids = self.live_ids() + [DEFAULT_RULE]
            return self.apply(counters_image(rng.choice(ids)))
        if self.ipv6_gangs and self.num_tiles >= GANG_TILES and rng.random() < 0.5:
            gang = GANG_TILES * rng.randrange(self.num_tiles // GANG_TILES)
            profile = rng.choice((PROFILE_IPV4, PROFILE_IPV6))
            return self.apply(profile_image(gang, profile, whole_gang=True))
        return self.apply(commit_image())

    def batch(self, length, commit=True):
        images = [self.command() for _ in range(length)]
        if commit:
            images.append(self.apply(commit_image()))
        return images


class BudgetPlanner:
    """Inserts and deletes crowded into one tile, so that chunk memories run
    close to their 64 vectors and deletes can leave stale slots."""

    def __init__(self, rng, tile=0, slots=120, wildcard_share=0.2):
        self.rng = rng
        self.model = Model(1 + tile, 1)
        self.tile = tile
        self.slots = slots
        self.wildcard_share = wildcard_share

    def rule(self):
        rng = self.rng
        if rng.random() < self.wildcard_share:
            return Rule(priority=rng.randrange(64), action=rng.getrandbits(32))
        return Rule(priority=rng.randrange(64), action=rng.getrandbits(32),
                    src_addr=((10 << 24) | (rng.randrange(256) << 16), 0xFFFF0000),
                    protocol=(rng.choice((6, 17)), 0xFF))

    def batch(self, length):
        images = []
        records = self.model.shadow.slots[self.tile]
        for _ in range(length):
            used = [slot for slot, record in enumerate(records) if record.state != "free"]
            open_slots = [slot for slot in range(self.slots) if records[slot].state != LIVE]
            if open_slots and (self.rng.random() < 0.6 or not used):
                image = insert_image(SLOTS * self.tile + self.rng.choice(open_slots), self.rule())
            else:
                image = delete_image(SLOTS * self.tile + self.rng.choice(used))
            self.model.execute(image)
            images.append(image)
        images.append(commit_image())
        self.model.execute(images[-1])
        return images

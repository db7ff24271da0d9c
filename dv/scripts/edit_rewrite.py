#!/usr/bin/env python3
# =============================================================================
# edit_rewrite.py : scapy parse and rewrite cases, tshark checksum check
# =============================================================================
"""Writes parse and header-rewrite cases, and checks delivered frames.

generate: scapy builds well-formed input frames and random FORWARD actions,
and produces each expected frame itself, with checksums recomputed from
scratch. One line per case: "case <input hex> <action hex> <expected hex>".

parse: scapy builds frames of every kind that the parser must handle, and
of the kinds it must flag, and gives each frame's expected key from its
own dissection. One line per case: "case <name> <graph> <port> <frame hex>
<key hex> <outer tags> <ip kind> <ip offset> <l4 kind> <l4 offset> <stage>".

nic: rewrite cases on IPv6 and VXLAN frames under the IPv6 and VXLAN
graph. One line per case: "case <name> <frame hex> <action hex> <outcome>
<expected hex or ->", the outcome being forward, to_host, tunnel_edit,
reach or ttl.

check: reads the frames the testbench delivered ("frame <hex>" lines),
or with --cases the expected frames of a case file, writes them to a pcap
file and has tshark verify every IPv4, TCP and UDP checksum, over IPv4
and IPv6 and in the inner frame of a VXLAN tunnel. Any bad checksum fails
the check.
"""

import argparse
import os
import random
import subprocess
import sys
import tempfile

from scapy.all import (ICMP, IP, TCP, UDP, Dot1AD, Dot1Q, Ether, IPOption,
                       Raw, wrpcap)
from scapy.layers.inet6 import (IPv6, IPv6ExtHdrDestOpt, IPv6ExtHdrFragment,
                                IPv6ExtHdrHopByHop, IPv6ExtHdrRouting, PadN,
                                ICMPv6Unknown, icmp6typescls)
from scapy.layers.ipsec import AH
from scapy.layers.vxlan import VXLAN

# Action word of the specification, section 5.1: field -> (high bit, width)
ACTION_FIELDS = {
    "kind": (233, 2),
    "queue": (231, 8),
    "vlan_op": (223, 2),
    "vlan_tci": (221, 16),
    "set_eth_src": (205, 1),
    "eth_src": (204, 48),
    "set_eth_dst": (156, 1),
    "eth_dst": (155, 48),
    "set_ip_src": (107, 1),
    "ip_src": (106, 32),
    "set_ip_dst": (74, 1),
    "ip_dst": (73, 32),
    "set_dscp": (41, 1),
    "dscp": (40, 6),
    "set_l4_src": (34, 1),
    "l4_src": (33, 16),
    "set_l4_dst": (17, 1),
    "l4_dst": (16, 16),
    "dec_ttl": (0, 1),
}

VLAN_KEEP, VLAN_SET, VLAN_PUSH, VLAN_POP = range(4)


def pack_action(action):
    word = 0
    for name, (high, width) in ACTION_FIELDS.items():
        value = action.get(name, 0)
        assert 0 <= value < (1 << width), name
        word |= value << (high - width + 1)
    return f"{word:059x}"


def mac(value):
    return ":".join(f"{(value >> (40 - 8 * index)) & 0xFF:02x}" for index in range(6))


def ipv4(value):
    return ".".join(str((value >> (24 - 8 * index)) & 0xFF) for index in range(4))


def random_frame(rng):
    frame = Ether(dst=mac(rng.getrandbits(48)), src=mac(rng.getrandbits(48)))
    for _ in range(rng.choice([0, 0, 1, 1, 2])):
        tag = Dot1Q if rng.random() < 0.5 else Dot1AD
        frame = frame / tag(prio=rng.getrandbits(3), dei=rng.getrandbits(1), vlan=rng.getrandbits(12))
    kind = rng.choice(["tcp", "tcp", "udp", "udp", "udp_zero", "icmp", "fragment", "other"])
    payload = Raw(bytes(rng.getrandbits(8) for _ in range(rng.randint(0, 160))))
    if kind == "other":
        # a local experimental EtherType, so scapy keeps the payload raw
        frame.lastlayer().type = 0x88B5
        frame = frame / payload
    else:
        header = IP(src=ipv4(rng.getrandbits(32)), dst=ipv4(rng.getrandbits(32)),
                    tos=rng.getrandbits(8), ttl=rng.randint(2, 255), id=rng.getrandbits(16),
                    flags="DF" if rng.random() < 0.5 else 0)
        if rng.random() < 0.4:
            header.options = [IPOption(b"\x01" * (4 * rng.randint(1, 10)))]
        if kind == "tcp":
            frame = frame / header / TCP(sport=rng.getrandbits(16), dport=rng.getrandbits(16),
                                         seq=rng.getrandbits(32), ack=rng.getrandbits(32),
                                         flags="PA", window=rng.getrandbits(16)) / payload
        elif kind in ("udp", "udp_zero"):
            frame = frame / header / UDP(sport=rng.getrandbits(16), dport=rng.getrandbits(16)) / payload
            if kind == "udp_zero":
                frame[UDP].chksum = 0
        elif kind == "icmp":
            frame = frame / header / ICMP(type=8, id=rng.getrandbits(16)) / payload
        else:
            header.frag = rng.randint(1, 1000)
            header.proto = rng.choice([6, 17])
            frame = frame / header / payload
    data = bytes(frame)
    return data.ljust(60, b"\x00")


def random_action(rng):
    action = {"kind": 0, "queue": rng.getrandbits(8), "vlan_op": rng.randint(0, 3),
              "vlan_tci": rng.getrandbits(16)}
    for flag, field, width in (("set_eth_src", "eth_src", 48), ("set_eth_dst", "eth_dst", 48),
                               ("set_ip_src", "ip_src", 32), ("set_ip_dst", "ip_dst", 32),
                               ("set_dscp", "dscp", 6), ("set_l4_src", "l4_src", 16),
                               ("set_l4_dst", "l4_dst", 16)):
        action[flag] = int(rng.random() < 0.6)
        action[field] = rng.getrandbits(width)
    action["dec_ttl"] = int(rng.random() < 0.5)
    return action


def tag_of(layer):
    return isinstance(layer, (Dot1Q, Dot1AD))


def expected_frame(data, action):
    frame = Ether(data)
    if action["set_eth_dst"]:
        frame.dst = mac(action["eth_dst"])
    if action["set_eth_src"]:
        frame.src = mac(action["eth_src"])

    # at most two tags are parsed, as in the key
    layer, tags = frame.payload, 0
    while tag_of(layer) and tags < 2:
        layer, tags = layer.payload, tags + 1
    if isinstance(layer, IP):
        header = layer
        if action["set_dscp"]:
            header.tos = (action["dscp"] << 2) | (header.tos & 3)
        if action["dec_ttl"]:
            header.ttl -= 1
        if action["set_ip_src"]:
            header.src = ipv4(action["ip_src"])
        if action["set_ip_dst"]:
            header.dst = ipv4(action["ip_dst"])
        if action["set_dscp"] or action["dec_ttl"] or action["set_ip_src"] or action["set_ip_dst"]:
            del header.chksum
        segment = header.payload
        if header.frag == 0 and isinstance(segment, (TCP, UDP)):
            if action["set_l4_src"]:
                segment.sport = action["l4_src"]
            if action["set_l4_dst"]:
                segment.dport = action["l4_dst"]
            changed = (action["set_ip_src"] or action["set_ip_dst"]
                       or action["set_l4_src"] or action["set_l4_dst"])
            if changed and not (isinstance(segment, UDP) and segment.chksum == 0):
                del segment.chksum

    tci = action["vlan_tci"]
    outer = frame.payload
    if action["vlan_op"] == VLAN_SET and tag_of(outer):
        outer.prio, outer.dei, outer.vlan = tci >> 13, (tci >> 12) & 1, tci & 0xFFF
    elif action["vlan_op"] == VLAN_PUSH:
        frame = (Ether(dst=frame.dst, src=frame.src, type=0x8100)
                 / Dot1Q(prio=tci >> 13, dei=(tci >> 12) & 1, vlan=tci & 0xFFF, type=frame.type)
                 / outer)
    elif action["vlan_op"] == VLAN_POP and tag_of(outer):
        frame = Ether(dst=frame.dst, src=frame.src, type=outer.type) / outer.payload
    return bytes(frame)


def generate(args):
    rng = random.Random(args.seed)
    with open(args.output, "w") as handle:
        handle.write(f"# edit rewrite cases from edit_rewrite.py, seed {args.seed}\n")
        for _ in range(args.count):
            data = random_frame(rng)
            action = random_action(rng)
            handle.write(f"case {data.hex()} {pack_action(action)} {expected_frame(data, action).hex()}\n")
    return 0


def check(args):
    frames = []
    if not os.path.exists(args.dump):
        print(f"{args.dump} not found, run the test that writes it first (make test)")
        return 1
    with open(args.dump) as handle:
        for line in handle:
            fields = line.split()
            if args.cases and fields and fields[0] == "case":
                # frames are the even-length hex fields; the action word has 59 digits
                for field in fields[1:]:
                    if len(field) >= 120 and len(field) % 2 == 0:
                        frames.append(Ether(bytes.fromhex(field)))
            elif len(fields) == 2 and fields[0] == "frame":
                frames.append(Ether(bytes.fromhex(fields[1])))
    if not frames:
        print("no frames to check")
        return 1
    with tempfile.NamedTemporaryFile(suffix=".pcap") as pcap:
        wrpcap(pcap.name, frames)
        result = subprocess.run(
            ["tshark", "-r", pcap.name,
             "-o", "ip.check_checksum:TRUE", "-o", "tcp.check_checksum:TRUE",
             "-o", "udp.check_checksum:TRUE", "-d", "udp.port==4789,vxlan",
             "-T", "fields", "-e", "frame.number", "-e", "frame.protocols",
             "-e", "ip.checksum.status", "-e", "tcp.checksum.status", "-e", "udp.checksum.status"],
            capture_output=True, text=True, check=False)
    if result.returncode != 0:
        print(result.stderr)
        return 1
    bad = 0
    good = 0
    other = 0
    ipv6_good = 0
    inner_good = 0
    for line in result.stdout.splitlines():
        fields = line.split("\t")
        protocols = fields[1].split(":") if len(fields) > 1 else []
        statuses = [value for field in fields[2:] for value in field.split(",") if value]
        # tshark gives 0 for a bad checksum, 1 for a good one, 2 if unverified
        # and 3 if not present (a UDP checksum of zero)
        good += statuses.count("1")
        other += sum(1 for value in statuses if value not in ("0", "1"))
        if "ipv6" in protocols:
            ipv6_good += sum(field.split(",").count("1") for field in fields[3:])
        if "vxlan" in protocols:
            # the outer IPv4 and UDP checksums come first, the rest are inner
            outer = protocols[:protocols.index("vxlan")]
            inner_good += statuses.count("1") - ("ip" in outer) - ("udp" in outer)
        if "0" in statuses:
            bad += 1
            print(f"bad checksum in frame {fields[0]}")
    print(f"{len(frames)} frames, {good} checksums good ({ipv6_good} TCP or UDP over IPv6, "
          f"{inner_good} in VXLAN inner frames), {other} not verified "
          f"(absent or unverifiable), {bad} frames with a bad checksum")
    return 1 if bad or good == 0 else 0


# -----------------------------------------------------------------------------
# Parse cases
# -----------------------------------------------------------------------------

# Key layout of the specification, section 3.1: field -> (high bit, width)
KEY_FIELDS = {
    "in_port": (511, 16), "tun_vni": (495, 24), "eth_src": (471, 48), "eth_dst": (423, 48),
    "eth_type": (375, 16), "vlan_id": (359, 12), "vlan_pcp": (347, 3), "ip_src": (344, 128),
    "ip_dst": (216, 128), "ip_proto": (88, 8), "ip_tos": (80, 6), "ip_label": (74, 20),
    "l4_src": (54, 16), "l4_dst": (38, 16), "user": (22, 3), "parse_incomplete": (19, 1),
    "tunnel": (18, 1), "vlan_tagged": (17, 1), "ip_fragment": (16, 1),
    "header_malformed": (15, 1),
}

WINDOW = 192
STAGES = 10
TPIDS = (0x8100, 0x88A8)
EXTENSIONS = {0: IPv6ExtHdrHopByHop, 43: IPv6ExtHdrRouting, 60: IPv6ExtHdrDestOpt}
TAG_CLASSES = (Dot1Q, Dot1AD)


def pack_key(fields):
    word = 0
    for name, (high, width) in KEY_FIELDS.items():
        value = fields.get(name, 0)
        assert 0 <= value < (1 << width), name
        word |= value << (high - width + 1)
    return f"{word:0128x}"


def mac_int(text):
    return int(text.replace(":", ""), 16)


def ipv4_mapped(text):
    return (0xFFFF << 32) | int.from_bytes(bytes(int(part) for part in text.split(".")), "big")


def ipv6_int(text):
    import socket
    return int.from_bytes(socket.inet_pton(socket.AF_INET6, text), "big")


def usable_stage(deepest):
    return 1 if deepest < 64 else 4 if deepest < 128 else 6


def icmp6_class(data):
    return icmp6typescls.get(data[0], ICMPv6Unknown) if data else ICMPv6Unknown


def as_class(layer, cls, data, offset):
    """The layer scapy dissected at offset, or the bytes there dissected as
    cls when scapy chose another class (it leaves some payloads raw)."""
    if isinstance(layer, cls):
        return layer
    return cls(data[offset:])


def header_steps(data, graph):
    """Steps of the graph through the frame, from scapy's dissection of the
    whole frame. Each step is (kind, layer, offset, length, deepest byte
    read, next class or None); the protocol rules restate the graph tables
    of the specification, sections 3.5 and 3.6."""
    steps = []
    layer = Ether(data)
    offset = 0
    kind = "l2"
    while layer is not None:
        if kind == "l2":
            tags = []
            inner = layer.payload
            while len(tags) < 2 and isinstance(inner, TAG_CLASSES):
                tags.append(inner)
                inner = inner.payload
            ether_type = tags[-1].type if tags else layer.type
            length = 14 + 4 * len(tags)
            step = {"kind": kind, "layer": layer, "tags": tags, "ether_type": ether_type,
                    "deepest": offset + 21}
            nxt = None
            if ether_type == 0x0800:
                nxt = ("ipv4", IP)
            elif ether_type == 0x86DD and graph == "ipv6":
                nxt = ("ipv6", IPv6)
        elif kind == "ipv4":
            length = (data[offset] & 0x0F) * 4 if offset < len(data) else 0
            step = {"kind": kind, "layer": layer, "deepest": offset + 9}
            nxt = None
            if layer.frag == 0:
                nxt = {6: ("ports", TCP), 17: ("ports", UDP), 1: ("icmp", ICMP)}.get(layer.proto)
        elif kind in ("ipv6", "ext", "ah", "frag"):
            if kind == "ipv6":
                length, deepest = 40, offset + 7
            elif kind == "ext":
                length, deepest = (layer.len + 1) * 8, offset + 1
            elif kind == "ah":
                length, deepest = layer.payloadlen * 4 + 8, offset + 1
            else:
                length, deepest = 8, offset + 3
            step = {"kind": kind, "layer": layer, "deepest": deepest}
            nxt = None
            if kind != "frag" or layer.offset == 0:
                header = layer.nh
                if header in EXTENSIONS:
                    nxt = ("ext", EXTENSIONS[header])
                elif header == 44:
                    nxt = ("frag", IPv6ExtHdrFragment)
                elif header == 51:
                    nxt = ("ah", AH)
                elif header == 6:
                    nxt = ("ports", TCP)
                elif header == 17:
                    nxt = ("ports", UDP)
                elif header == 58:
                    nxt = ("icmp", None)
        elif kind == "ports":
            length = 20 if isinstance(layer, TCP) else 8
            step = {"kind": kind, "layer": layer, "deepest": offset + 3}
            nxt = None
            if graph == "ipv6" and isinstance(layer, UDP) and layer.dport == 4789:
                nxt = ("tunnel", VXLAN)
        elif kind == "icmp":
            length = 4
            step = {"kind": kind, "layer": layer, "deepest": offset + 1}
            nxt = None
        else:
            length = 8
            step = {"kind": kind, "layer": layer, "deepest": offset + 1}
            nxt = ("l2", Ether) if int(layer.flags) & 0x08 else None
        step["offset"] = offset
        step["length"] = length
        steps.append(step)
        if nxt is None:
            break
        offset += length
        kind, cls = nxt
        if offset + 64 > len(data):
            # room for the header fields past the end, which are never used
            data = data + bytes(offset + 64 - len(data))
        if cls is None:
            cls = icmp6_class(data[offset:])
        following = layer.payload
        if step["kind"] == "l2" and step["tags"]:
            following = step["tags"][-1].payload
        layer = as_class(following, cls, data, offset)
    return steps


def expected_parse(frame, length, graph, port):
    """Key and parse facts of the specification, section 3.2, applied to
    scapy's dissection of the whole frame when only its first length bytes
    are received."""
    steps = header_steps(frame, graph)
    recorded = []
    ending = "done"
    stage = 0
    for step in steps:
        deepest = step["deepest"]
        need = usable_stage(deepest) if deepest < WINDOW else 0
        stage = max(stage + 1, need)
        if stage > STAGES:
            stage = STAGES + 1
            ending = "incomplete"
            break
        if deepest >= WINDOW:
            ending = "incomplete"
            break
        end = step["offset"] + step["length"]
        if end > WINDOW:
            ending = "incomplete"
            break
        if end > length:
            ending = "malformed"
            break
        layer = step["layer"]
        if step["kind"] == "ipv4" and (layer.version != 4 or layer.ihl < 5):
            ending = "malformed"
            break
        if step["kind"] == "ipv6" and layer.version != 6:
            ending = "malformed"
            break
        step["stage"] = stage
        recorded.append(step)

    fields = {"in_port": port, "header_malformed": int(ending == "malformed"),
              "parse_incomplete": int(ending == "incomplete")}
    tunnels = [index for index, step in enumerate(recorded) if step["kind"] == "tunnel"]
    inner = recorded[tunnels[-1] + 1:] if tunnels else recorded
    if tunnels:
        fields["tunnel"] = 1
        fields["tun_vni"] = recorded[tunnels[-1]]["layer"].vni
    l2 = [step for step in inner if step["kind"] == "l2"]
    if l2:
        step = l2[-1]
        fields["eth_dst"] = mac_int(step["layer"].dst)
        fields["eth_src"] = mac_int(step["layer"].src)
        fields["eth_type"] = step["ether_type"]
        if step["tags"]:
            fields["vlan_tagged"] = 1
            fields["vlan_pcp"] = step["tags"][0].prio
            fields["vlan_id"] = step["tags"][0].vlan
    ip_index = [index for index, step in enumerate(inner) if step["kind"] in ("ipv4", "ipv6")]
    ip_kind, ip_offset = 0, -1
    if ip_index:
        step = inner[ip_index[-1]]
        layer = step["layer"]
        ip_offset = step["offset"]
        after = inner[ip_index[-1] + 1:]
        if step["kind"] == "ipv4":
            ip_kind = 4
            fields["ip_src"] = ipv4_mapped(layer.src)
            fields["ip_dst"] = ipv4_mapped(layer.dst)
            fields["ip_tos"] = layer.tos >> 2
            fields["ip_proto"] = layer.proto
            fields["ip_fragment"] = int(bool(int(layer.flags) & 1) or layer.frag != 0)
        else:
            ip_kind = 6
            fields["ip_src"] = ipv6_int(layer.src)
            fields["ip_dst"] = ipv6_int(layer.dst)
            fields["ip_tos"] = layer.tc >> 2
            fields["ip_label"] = layer.fl
            extensions = [later for later in after if later["kind"] in ("ext", "ah", "frag")]
            fields["ip_proto"] = extensions[-1]["layer"].nh if extensions else layer.nh
            fragments = [later for later in after if later["kind"] == "frag"]
            if fragments:
                last = fragments[-1]["layer"]
                fields["ip_fragment"] = int(last.m != 0 or last.offset != 0)
    l4 = [step for step in inner if step["kind"] in ("ports", "icmp")]
    l4_kind, l4_offset = 0, -1
    if l4:
        step = l4[-1]
        l4_offset = step["offset"]
        if step["kind"] == "ports":
            l4_kind = 1
            fields["l4_src"] = step["layer"].sport
            fields["l4_dst"] = step["layer"].dport
        else:
            l4_kind = 2
            fields["l4_src"] = step["layer"].type
            fields["l4_dst"] = step["layer"].code
    outer_tags = len(steps[0]["tags"])
    final = recorded[-1]["stage"] if recorded and ending == "done" else stage
    return (pack_key(fields), outer_tags, ip_kind, ip_offset, l4_kind, l4_offset, final)


def address6(rng):
    return ":".join(f"{rng.getrandbits(16):x}" for _ in range(8))


def address4(rng):
    return ipv4(rng.getrandbits(32))


def l2_header(rng, tags):
    frame = Ether(dst=mac(rng.getrandbits(48) & ~(1 << 40)), src=mac(rng.getrandbits(48)))
    for index in range(tags):
        tag = Dot1AD if (index == 0 and rng.random() < 0.3) else Dot1Q
        frame = frame / tag(prio=rng.getrandbits(3), dei=rng.getrandbits(1), vlan=rng.getrandbits(12))
    return frame


def ipv4_header(rng, options=0, frag=0, more=0):
    header = IP(src=address4(rng), dst=address4(rng), tos=rng.getrandbits(8),
                ttl=rng.randint(2, 255), id=rng.getrandbits(16), frag=frag,
                flags=("MF" if more else 0))
    if options:
        header.options = [IPOption(b"\x01" * (options - 1) + b"\x00")]
    return header


def ipv6_header(rng, hlim=None):
    return IPv6(src=address6(rng), dst=address6(rng), tc=rng.getrandbits(8),
                fl=rng.getrandbits(20), hlim=rng.randint(2, 255) if hlim is None else hlim)


def extension(rng, kind, size=None):
    """IPv6 extension header of a kind, next header filled in later"""
    if kind in ("hbh", "dst"):
        units = rng.randint(0, 2) if size is None else size // 8 - 1
        option = PadN(optdata=bytes(8 * units + 4))
        cls = IPv6ExtHdrHopByHop if kind == "hbh" else IPv6ExtHdrDestOpt
        return cls(options=[option]), {"hbh": 0, "dst": 60}[kind]
    if kind == "rt":
        # no segments left, so every checksum uses the IPv6 destination
        return IPv6ExtHdrRouting(addresses=[address6(rng) for _ in range(rng.randint(1, 2))],
                                 segleft=0), 43
    if kind == "ah":
        return AH(payloadlen=4, spi=rng.getrandbits(32), seq=rng.getrandbits(32),
                  icv=bytes(rng.getrandbits(8) for _ in range(12))), 51
    if kind == "frag":
        return IPv6ExtHdrFragment(offset=0, m=1, id=rng.getrandbits(32)), 44
    return IPv6ExtHdrFragment(offset=rng.randint(1, 1000), m=rng.getrandbits(1),
                              id=rng.getrandbits(32)), 44


def upper(rng, kind, version):
    if kind == "tcp":
        return TCP(sport=rng.getrandbits(16), dport=rng.getrandbits(16), seq=rng.getrandbits(32),
                   flags="PA", window=rng.getrandbits(16)), 6
    if kind == "udp":
        port = rng.getrandbits(16)
        if port == 4789:
            port = 4790
        return UDP(sport=rng.getrandbits(16), dport=port), 17
    if version == 6:
        cls = rng.choice([icmp6typescls[128], icmp6typescls[129], icmp6typescls[1]])
        return cls(), 58
    return ICMP(type=rng.choice([0, 3, 8, 11]), code=rng.randint(0, 3)), 1


def payload(rng, low=0, high=64):
    return Raw(bytes(rng.getrandbits(8) for _ in range(rng.randint(low, high))))


def ipv6_chain(rng, exts, l4, hlim=None):
    """IPv6 header, extension headers and upper layer with every next header set"""
    header = ipv6_header(rng, hlim)
    parts = [extension(rng, kind) if isinstance(kind, str) else kind for kind in exts]
    layer, proto = upper(rng, l4, 6) if isinstance(l4, str) else l4
    chain = layer / payload(rng)
    for part, code in reversed(parts):
        part.nh = proto
        chain = part / chain
        proto = code
    header.nh = proto
    return header / chain


def ipv4_packet(rng, l4, options=0, frag=0, more=0):
    header = ipv4_header(rng, options, frag, more)
    if frag:
        header.proto = {"tcp": 6, "udp": 17, "icmp": 1}[l4]
        return header / payload(rng, 8, 64)
    layer, _ = upper(rng, l4, 4)
    return header / layer / payload(rng)


def vxlan(rng, inner, outer_tags, outer="ipv4", options=0, flags=0x08):
    tunnel = UDP(sport=rng.getrandbits(16), dport=4789) / VXLAN(flags=flags, vni=rng.getrandbits(24))
    if outer == "ipv4":
        network = ipv4_header(rng, options) / tunnel
    else:
        network = ipv6_header(rng)
        network.nh = 17
        network = network / tunnel
    return l2_header(rng, outer_tags) / network / inner


def finish(frame):
    return bytes(frame).ljust(60, b"\x00")


def parse_frames(rng):
    """(name, graph, frame bytes) of every case"""
    cases = []

    def add(name, graph, frame, cut=None):
        data = finish(frame)
        assert cut is None or 60 <= cut < len(data), name
        cases.append((name, graph, data, len(data) if cut is None else cut))

    # release 1.0 kinds, under both graphs
    for graph in ("reset", "ipv6"):
        for tags in range(3):
            for l4 in ("tcp", "udp", "icmp"):
                for _ in range(3):
                    options = rng.choice([0, 0, 4, 12, 40]) if tags < 2 else rng.choice([0, 8, 40])
                    add(f"ipv4_{l4}_tags{tags}", graph,
                        l2_header(rng, tags) / ipv4_packet(rng, l4, options))
            add(f"ipv4_first_fragment_tags{tags}", graph,
                l2_header(rng, tags) / ipv4_packet(rng, "tcp", 0, 0, 1))
            add(f"ipv4_later_fragment_tags{tags}", graph,
                l2_header(rng, tags) / ipv4_packet(rng, rng.choice(["tcp", "udp"]), 0,
                                                   rng.randint(1, 500), rng.getrandbits(1)))
            add(f"ipv4_gre_tags{tags}", graph,
                l2_header(rng, tags) / ipv4_header(rng) / Raw(bytes(40)))
            frame = l2_header(rng, tags)
            if tags:
                [layer for layer in frame.iterpayloads() if isinstance(layer, TAG_CLASSES)][-1].type = 0x88B5
            else:
                frame.type = 0x88B5
            frame = frame / payload(rng, 46, 80)
            add(f"other_ethertype_tags{tags}", graph, frame)
        add("three_tags", graph,
            l2_header(rng, 2) / Dot1Q(vlan=7) / ipv4_packet(rng, "udp"))
        add("tcp_options_second_beat", graph,
            l2_header(rng, 2) / ipv4_packet(rng, "tcp", 40))

        # malformed and truncated IPv4
        frame = l2_header(rng, 1) / ipv4_packet(rng, "tcp")
        frame[IP].version = 5
        add("ipv4_version_5", graph, frame)
        frame = l2_header(rng, 0) / ipv4_packet(rng, "udp")
        frame[IP].ihl = 3
        add("ipv4_ihl_3", graph, frame)
        add("ipv4_options_past_end", graph, l2_header(rng, 2) / ipv4_packet(rng, "tcp", 40), 70)
        add("tcp_past_end", graph, l2_header(rng, 2) / ipv4_packet(rng, "tcp", 40), 92)
        add("udp_past_end", graph, l2_header(rng, 2) / ipv4_packet(rng, "udp", 36), 60 + 20)

    # IPv6 and VXLAN frames under the reset graph keep their outer key
    add("reset_ipv6", "reset", l2_header(rng, 1) / ipv6_chain(rng, [], "tcp"))
    add("reset_vxlan", "reset",
        vxlan(rng, l2_header(rng, 0) / ipv4_packet(rng, "tcp"), 1))

    # IPv6 with up to two extension headers
    kinds = ["hbh", "rt", "dst", "frag", "ah"]
    for tags in range(3):
        for l4 in ("tcp", "udp", "icmp"):
            add(f"ipv6_{l4}_tags{tags}", "ipv6", l2_header(rng, tags) / ipv6_chain(rng, [], l4))
            for first in kinds:
                add(f"ipv6_{first}_{l4}_tags{tags}", "ipv6",
                    l2_header(rng, tags) / ipv6_chain(rng, [first], l4))
                second = rng.choice(kinds)
                add(f"ipv6_{first}_{second}_{l4}_tags{tags}", "ipv6",
                    l2_header(rng, tags) / ipv6_chain(rng, [first, second], l4))
    for tags in range(3):
        add(f"ipv6_later_fragment_tags{tags}", "ipv6",
            l2_header(rng, tags) / ipv6_chain(rng, ["later"], "udp"))
        add(f"ipv6_hbh_later_fragment_tags{tags}", "ipv6",
            l2_header(rng, tags) / ipv6_chain(rng, ["hbh", "later"], "tcp"))
        add(f"ipv6_no_next_tags{tags}", "ipv6",
            l2_header(rng, tags) / ipv6_chain(rng, [], (Raw(bytes(16)), 59)))
        add(f"ipv6_dst_esp_tags{tags}", "ipv6",
            l2_header(rng, tags) / ipv6_chain(rng, ["dst"], (Raw(bytes(24)), 50)))

    # VXLAN over IPv4 with options and over IPv6
    for outer_tags in range(3):
        for inner_tags in range(3):
            options = rng.choice([0, 4, 20, 40])
            add(f"vxlan4_opt{options}_tags{outer_tags}{inner_tags}_ipv4", "ipv6",
                vxlan(rng, l2_header(rng, inner_tags) / ipv4_packet(rng, rng.choice(["tcp", "udp", "icmp"])),
                      outer_tags, "ipv4", options))
            add(f"vxlan4_tags{outer_tags}{inner_tags}_ipv6", "ipv6",
                vxlan(rng, l2_header(rng, inner_tags) /
                      ipv6_chain(rng, [rng.choice(kinds)], rng.choice(["tcp", "udp", "icmp"])),
                      outer_tags, "ipv4", rng.choice([0, 8])))
            add(f"vxlan6_tags{outer_tags}{inner_tags}_ipv4", "ipv6",
                vxlan(rng, l2_header(rng, inner_tags) / ipv4_packet(rng, rng.choice(["tcp", "udp", "icmp"])),
                      outer_tags, "ipv6"))
            add(f"vxlan6_tags{outer_tags}{inner_tags}_ipv6", "ipv6",
                vxlan(rng, l2_header(rng, inner_tags) /
                      ipv6_chain(rng, [rng.choice(["hbh", "dst", "frag"])], rng.choice(["tcp", "udp"])),
                      outer_tags, "ipv6"))
    # the eight-step frame of the specification, inner TCP at byte 140
    add("eight_steps", "ipv6",
        vxlan(rng, l2_header(rng, 1) / ipv6_chain(rng, [extension(rng, "hbh", 8)], "tcp"), 1, "ipv6"))
    add("vxlan_no_i_flag", "ipv6",
        vxlan(rng, l2_header(rng, 0) / ipv4_packet(rng, "tcp"), 1, "ipv4", 0, 0x00))
    add("vxlan_reset_graph_inner_ipv6", "reset",
        vxlan(rng, l2_header(rng, 0) / ipv6_chain(rng, [], "udp"), 0, "ipv6"))

    # stages, window and truncation
    add("eleven_stages", "ipv6",
        l2_header(rng, 0) / ipv6_chain(rng, [extension(rng, "dst", 8) for _ in range(9)], "tcp"))
    add("ten_stages", "ipv6",
        l2_header(rng, 0) / ipv6_chain(rng, [extension(rng, "dst", 8) for _ in range(7)], "udp"))
    add("lookahead_past_window", "ipv6",
        l2_header(rng, 0) / ipv6_chain(rng, [extension(rng, "hbh", 160)], "tcp"))
    add("tcp_past_window", "ipv6",
        l2_header(rng, 0) / ipv6_chain(rng, [extension(rng, "hbh", 120)], "tcp"))
    add("tcp_past_window_and_end", "ipv6",
        l2_header(rng, 0) / ipv6_chain(rng, [extension(rng, "hbh", 120)], "tcp"), 190)
    add("vxlan4_inner_options_past_window", "ipv6",
        vxlan(rng, l2_header(rng, 2) / ipv4_packet(rng, "tcp", 40), 2, "ipv4", 40))
    add("ipv6_past_end", "ipv6", l2_header(rng, 2) / ipv6_chain(rng, [], "tcp"), 60)
    add("ipv6_extension_past_end", "ipv6",
        l2_header(rng, 1) / ipv6_chain(rng, [extension(rng, "hbh", 24)], "tcp"), 70)
    add("ipv6_tcp_past_end", "ipv6", l2_header(rng, 1) / ipv6_chain(rng, ["rt"], "tcp"), 100)
    frame = l2_header(rng, 1) / ipv6_chain(rng, [], "udp")
    frame[IPv6].version = 4
    add("ipv6_version_4", "ipv6", frame)
    frame = vxlan(rng, l2_header(rng, 1) / ipv4_packet(rng, "udp"), 0, "ipv4")
    frame[VXLAN].payload[IP].version = 6
    add("vxlan_inner_ipv4_version_6", "ipv6", frame)
    add("vxlan_inner_l2_past_end", "ipv6",
        vxlan(rng, l2_header(rng, 2) / ipv4_packet(rng, "tcp"), 0, "ipv4"), 60)
    add("vxlan_inner_ipv4_past_end", "ipv6",
        vxlan(rng, l2_header(rng, 0) / ipv4_packet(rng, "tcp"), 0, "ipv4"), 66)
    add("vxlan6_inner_tcp_past_end", "ipv6",
        vxlan(rng, l2_header(rng, 0) / ipv6_chain(rng, ["dst"], "tcp"), 1, "ipv6"), 150)
    return cases


def generate_parse(args):
    rng = random.Random(args.seed)
    count = 0
    with open(args.output, "w") as handle:
        handle.write("# parse cases generated by dv/scripts/edit_rewrite.py parse "
                     f"dv/tests/cases/parse_keys.txt --seed {args.seed}\n")
        for name, graph, data, length in parse_frames(rng):
            port = rng.getrandbits(1)
            key, tags, ip_kind, ip_offset, l4_kind, l4_offset, stage = expected_parse(
                data, length, graph, port)
            handle.write(f"case {name} {graph} {port} {data[:length].hex()} {key} {tags} {ip_kind} "
                         f"{ip_offset} {l4_kind} {l4_offset} {stage}\n")
            count += 1
    print(f"{count} parse cases written to {args.output}")
    return 0


# -----------------------------------------------------------------------------
# Rewrite cases of the nic on IPv6 and VXLAN frames
# -----------------------------------------------------------------------------

REACH = 128
L3_L4_EDITS = ("set_ip_src", "set_ip_dst", "set_dscp", "set_l4_src", "set_l4_dst", "dec_ttl")


def parse_facts(data):
    """Headers that the editor acts on, from the parse of the specification
    under the IPv6 and VXLAN graph (section 5.3)."""
    key, tags, ip_kind, ip_offset, l4_kind, l4_offset, _ = expected_parse(data, len(data), "ipv6", 0)
    word = int(key, 16)

    def field(name):
        high, width = KEY_FIELDS[name]
        return (word >> (high - width + 1)) & ((1 << width) - 1)

    has_ip = ip_kind != 0 and not field("header_malformed")
    has_l4 = has_ip and l4_kind == 1 and field("ip_proto") in (6, 17)
    return {"tags": tags, "tunnel": field("tunnel"), "ip": ip_kind if has_ip else 0,
            "ip_offset": ip_offset, "l4": field("ip_proto") if has_l4 else 0,
            "l4_offset": l4_offset}


def deepest_write(facts, action):
    """Last byte that the applicable edits write, checksums included"""
    writes = [-1]
    ip, l4 = facts["ip_offset"], facts["l4_offset"]
    check = -1
    if facts["l4"]:
        check = l4 + (17 if facts["l4"] == 6 else 7)
    if action["set_eth_dst"] or action["set_eth_src"]:
        writes.append(11)
    if action["vlan_op"] == VLAN_PUSH or (action["vlan_op"] in (VLAN_SET, VLAN_POP) and facts["tags"]):
        writes.append(15)
    if facts["ip"] == 4:
        if action["set_dscp"] or action["dec_ttl"]:
            writes.append(ip + 11)
        if action["set_ip_src"]:
            writes += [ip + 15, check]
        if action["set_ip_dst"]:
            writes += [ip + 19, check]
    if facts["ip"] == 6:
        if action["set_dscp"]:
            writes.append(ip + 1)
        if action["dec_ttl"]:
            writes.append(ip + 7)
    if facts["l4"]:
        if action["set_l4_src"]:
            writes += [l4 + 1, check]
        if action["set_l4_dst"]:
            writes += [l4 + 3, check]
    return max(writes)


def nic_outcome(data, action):
    """Disposition of the specification, section 5.2, and the expected frame
    edited by scapy with its checksums recomputed from scratch."""
    facts = parse_facts(data)
    if action["kind"] == 1:
        return "drop", None
    if facts["tunnel"] and any(action[name] for name in L3_L4_EDITS):
        return "tunnel_edit", None
    frame = Ether(data)
    network = None
    if facts["ip"]:
        network = frame[IP] if facts["ip"] == 4 else frame[IPv6]
    if action["dec_ttl"] and network is not None:
        if (network.ttl if facts["ip"] == 4 else network.hlim) <= 1:
            return "ttl", None
    if deepest_write(facts, action) >= REACH:
        return "reach", None

    # field rewrites, only on an untunneled frame here
    if network is not None and facts["ip"] == 6:
        if action["set_dscp"]:
            network.tc = (action["dscp"] << 2) | (network.tc & 3)
        if action["dec_ttl"]:
            network.hlim -= 1
    if network is not None and facts["ip"] == 4:
        if action["set_dscp"]:
            network.tos = (action["dscp"] << 2) | (network.tos & 3)
        if action["dec_ttl"]:
            network.ttl -= 1
        if action["set_ip_src"]:
            network.src = ipv4(action["ip_src"])
        if action["set_ip_dst"]:
            network.dst = ipv4(action["ip_dst"])
        if action["set_dscp"] or action["dec_ttl"] or action["set_ip_src"] or action["set_ip_dst"]:
            del network.chksum
    if facts["l4"]:
        segment = frame[TCP] if facts["l4"] == 6 else frame[UDP]
        changed = action["set_l4_src"] or action["set_l4_dst"]
        if action["set_l4_src"]:
            segment.sport = action["l4_src"]
        if action["set_l4_dst"]:
            segment.dport = action["l4_dst"]
        if facts["ip"] == 4:
            changed = changed or action["set_ip_src"] or action["set_ip_dst"]
            if isinstance(segment, UDP) and segment.chksum == 0:
                changed = False
        if changed:
            del segment.chksum
    if action["set_eth_dst"]:
        frame.dst = mac(action["eth_dst"])
    if action["set_eth_src"]:
        frame.src = mac(action["eth_src"])

    # VLAN operation on the outer Ethernet header
    tci = action["vlan_tci"]
    outer = frame.payload
    tagged = facts["tags"] != 0
    if action["vlan_op"] == VLAN_SET and tagged:
        outer.prio, outer.dei, outer.vlan = tci >> 13, (tci >> 12) & 1, tci & 0xFFF
    elif action["vlan_op"] == VLAN_PUSH:
        frame = (Ether(dst=frame.dst, src=frame.src, type=0x8100)
                 / Dot1Q(prio=tci >> 13, dei=(tci >> 12) & 1, vlan=tci & 0xFFF, type=frame.type)
                 / outer)
    elif action["vlan_op"] == VLAN_POP and tagged:
        frame = Ether(dst=frame.dst, src=frame.src, type=outer.type) / outer.payload
    edited = bytes(frame)
    return ("to_host" if action["kind"] == 2 else "forward"), edited


def nic_action(rng, l2_only=False, edit_percent=50):
    action = random_action(rng)
    for flag in ("set_eth_src", "set_eth_dst", "set_ip_src", "set_ip_dst", "set_dscp",
                 "set_l4_src", "set_l4_dst", "dec_ttl"):
        action[flag] = int(rng.random() * 100 < edit_percent)
    action["kind"] = 2 if rng.random() < 0.15 else 0
    if l2_only:
        for flag in L3_L4_EDITS:
            action[flag] = 0
    return action


def nic_frames(rng):
    """(name, frame bytes, action) of every rewrite case"""
    cases = []
    kinds = ["hbh", "rt", "dst", "frag"]

    def add(name, frame, action, cut=None):
        data = finish(frame)
        if cut is not None:
            data = data[:cut]
        cases.append((name, data, action))

    for tags in range(3):
        for l4 in ("tcp", "udp", "icmp"):
            for _ in range(4):
                exts = [rng.choice(kinds) for _ in range(rng.randint(0, 2))]
                add(f"ipv6_{'_'.join(exts + [l4])}_tags{tags}",
                    l2_header(rng, tags) / ipv6_chain(rng, exts, l4), nic_action(rng))
        for _ in range(2):
            exts = [rng.choice(kinds) for _ in range(rng.randint(0, 1))]
            add(f"ipv6_hop_limit_low_tags{tags}",
                l2_header(rng, tags) / ipv6_chain(rng, exts, rng.choice(["tcp", "udp"]),
                                                  hlim=rng.randint(0, 1)), dict(nic_action(rng), dec_ttl=1))
        add(f"ipv6_later_fragment_tags{tags}",
            l2_header(rng, tags) / ipv6_chain(rng, ["later"], "udp"),
            dict(nic_action(rng), set_l4_src=1, set_l4_dst=1))

    # UDP checksums that the port edit takes through zero
    for tags in range(3):
        frame = l2_header(rng, tags) / ipv6_chain(rng, [], "udp")
        data = finish(frame)
        action = dict(nic_action(rng, edit_percent=0), set_l4_dst=1)
        dissected = Ether(data)
        port = dissected[UDP].dport
        check = dissected[UDP].chksum
        # ones' complement: raising the port by the checksum value sends
        # the checksum to 0x0000, which must leave as 0xFFFF
        total = port + check
        total = (total & 0xFFFF) + (total >> 16)
        action["l4_dst"] = total & 0xFFFF
        add(f"ipv6_udp_checksum_through_zero_tags{tags}", frame, action)

    # reach of the editor: the TCP checksum at bytes 126 and 127, then past
    add("ipv6_tcp_checksum_at_reach", l2_header(rng, 0) /
        ipv6_chain(rng, [extension(rng, "hbh", 56)], "tcp"), dict(nic_action(rng), set_l4_src=1))
    add("ipv6_tcp_checksum_past_reach", l2_header(rng, 1) /
        ipv6_chain(rng, [extension(rng, "hbh", 56)], "tcp"), dict(nic_action(rng), set_l4_dst=1))
    add("ipv6_udp_past_reach", l2_header(rng, 2) /
        ipv6_chain(rng, [extension(rng, "dst", 64)], "udp"), dict(nic_action(rng), set_l4_src=1))
    add("ipv6_past_reach_l2_edit", l2_header(rng, 2) /
        ipv6_chain(rng, [extension(rng, "dst", 64)], "udp"), nic_action(rng, l2_only=True))

    # truncated, so header_malformed: MAC and VLAN edits only
    add("ipv6_tcp_past_end", l2_header(rng, 1) / ipv6_chain(rng, ["dst"], "tcp"),
        dict(nic_action(rng), set_l4_src=1, set_dscp=1), 80)

    # VXLAN: L2 edits on the outer header, any other edit to the host
    for outer in ("ipv4", "ipv6"):
        for outer_tags in range(3):
            for inner_tags in (0, 1):
                inner = l2_header(rng, inner_tags) / (
                    ipv4_packet(rng, rng.choice(["tcp", "udp"])) if rng.random() < 0.5 else
                    ipv6_chain(rng, [rng.choice(["hbh", "dst"])], rng.choice(["tcp", "udp"])))
                options = rng.choice([0, 8]) if outer == "ipv4" else 0
                add(f"vxlan_{outer}_tags{outer_tags}{inner_tags}_l2_edit",
                    vxlan(rng, inner, outer_tags, outer, options), nic_action(rng, l2_only=True))
                inner = l2_header(rng, inner_tags) / ipv4_packet(rng, "tcp")
                action = nic_action(rng, l2_only=True)
                action[rng.choice(L3_L4_EDITS)] = 1
                add(f"vxlan_{outer}_tags{outer_tags}{inner_tags}_tunnel_edit",
                    vxlan(rng, inner, outer_tags, outer), action)
    return cases


def generate_nic(args):
    rng = random.Random(args.seed)
    count = 0
    with open(args.output, "w") as handle:
        handle.write("# nic rewrite cases generated by dv/scripts/edit_rewrite.py nic "
                     f"dv/tests/cases/nic_rewrite.txt --seed {args.seed}\n")
        for name, data, action in nic_frames(rng):
            outcome, edited = nic_outcome(data, action)
            handle.write(f"case {name} {data.hex()} {pack_action(action)} {outcome} "
                         f"{edited.hex() if edited is not None else '-'}\n")
            count += 1
    print(f"{count} rewrite cases written to {args.output}")
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    commands = parser.add_subparsers(dest="command", required=True)
    make = commands.add_parser("generate")
    make.add_argument("output")
    make.add_argument("--count", type=int, default=200)
    make.add_argument("--seed", type=int, default=1)
    keys = commands.add_parser("parse")
    keys.add_argument("output")
    keys.add_argument("--seed", type=int, default=1)
    rewrites = commands.add_parser("nic")
    rewrites.add_argument("output")
    rewrites.add_argument("--seed", type=int, default=1)
    verify = commands.add_parser("check")
    verify.add_argument("dump")
    verify.add_argument("--cases", action="store_true",
                        help="check the input and expected frames of a case file")
    args = parser.parse_args()
    if args.command == "parse":
        return generate_parse(args)
    if args.command == "nic":
        return generate_nic(args)
    return generate(args) if args.command == "generate" else check(args)


if __name__ == "__main__":
    sys.exit(main())

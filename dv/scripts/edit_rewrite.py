#!/usr/bin/env python3
# =============================================================================
# edit_rewrite.py : scapy rewrite cases and tshark checksum check
# =============================================================================
"""Writes header-rewrite cases for the edit testbench, and checks its output.

generate: scapy builds well-formed input frames and random FORWARD actions,
and produces each expected frame itself, with checksums recomputed from
scratch. One line per case: "case <input hex> <action hex> <expected hex>".

check: reads the frames the testbench delivered ("frame <hex>" lines),
writes them to a pcap file and has tshark verify every IPv4, TCP and UDP
checksum. Any bad checksum fails the check.
"""

import argparse
import os
import random
import subprocess
import sys
import tempfile

from scapy.all import (ICMP, IP, TCP, UDP, Dot1AD, Dot1Q, Ether, IPOption,
                       Raw, wrpcap)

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
        print(f"{args.dump} not found, run the edit/scapy test first (make test)")
        return 1
    with open(args.dump) as handle:
        for line in handle:
            fields = line.split()
            if len(fields) == 2 and fields[0] == "frame":
                frames.append(Ether(bytes.fromhex(fields[1])))
    if not frames:
        print("no frames to check")
        return 1
    with tempfile.NamedTemporaryFile(suffix=".pcap") as pcap:
        wrpcap(pcap.name, frames)
        result = subprocess.run(
            ["tshark", "-r", pcap.name,
             "-o", "ip.check_checksum:TRUE", "-o", "tcp.check_checksum:TRUE",
             "-o", "udp.check_checksum:TRUE",
             "-T", "fields", "-e", "frame.number",
             "-e", "ip.checksum.status", "-e", "tcp.checksum.status", "-e", "udp.checksum.status"],
            capture_output=True, text=True, check=False)
    if result.returncode != 0:
        print(result.stderr)
        return 1
    bad = 0
    good = 0
    other = 0
    for line in result.stdout.splitlines():
        fields = line.split("\t")
        statuses = [value for field in fields[1:] for value in field.split(",") if value]
        # tshark gives 0 for a bad checksum, 1 for a good one, 2 if unverified
        # and 3 if not present (a UDP checksum of zero)
        good += statuses.count("1")
        other += sum(1 for value in statuses if value not in ("0", "1"))
        if "0" in statuses:
            bad += 1
            print(f"bad checksum in frame {fields[0]}")
    print(f"{len(frames)} frames, {good} checksums good, {other} not verified "
          f"(absent or unverifiable), {bad} frames with a bad checksum")
    return 1 if bad or good == 0 else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    commands = parser.add_subparsers(dest="command", required=True)
    make = commands.add_parser("generate")
    make.add_argument("output")
    make.add_argument("--count", type=int, default=200)
    make.add_argument("--seed", type=int, default=1)
    verify = commands.add_parser("check")
    verify.add_argument("dump")
    args = parser.parse_args()
    return generate(args) if args.command == "generate" else check(args)


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Check frames dumped by the testbench with scapy's RoCE layer.

With --reflect, every SACK that an instance sends must reflect in CC_STATE the
entropy value and METH path index of a data frame that the instance received
before it, one that arrived ECN-marked when the marked flag is set.

Exit status: 0 every frame passed, 1 a frame failed a check, 2 the dump is
missing, empty or has a line that does not parse, 3 scapy is not installed.
"""

import argparse
import sys

EXIT_FRAME = 1
EXIT_INPUT = 2
EXIT_TOOL = 3

ETHERTYPE_IPV6 = 0x86DD
ROCE_PORT = 4791
DATA_OPCODES = {0xC0, 0xC1}
KNOWN_OPCODES = DATA_OPCODES | {0xC8, 0xC9, 0xCA, 0xD0, 0xD1}
ETH_LEN = 14
IPV6_OFFSET = 14
UDP_OFFSET = 54
BTH_OFFSET = 62
REQUEST_OFFSET = 74
METH_LEN = 8
TSETH_LEN = 8
RETH_LEN = 16
IMM_LEN = 4
ICRC_LEN = 4
TSH_BIT = 5
RTX_BIT = 6
ENDPOINT_OPCODES = {0xD0, 0xD1}
ECN_NOT_ECT = 0
ECN_ECT0 = 2
ECN_CE = 3
DIRECTIONS = {"tx", "rx"}
SACK_OPCODE = 0xC8
METH_PATH_BYTE = REQUEST_OFFSET + 6
SETH_LEN = 24
CC_REFLECT_OFFSET = REQUEST_OFFSET + SETH_LEN + 8
CC_MARK_OFFSET = REQUEST_OFFSET + SETH_LEN + 11
CC_TS_OFFSET = REQUEST_OFFSET + SETH_LEN + 12
CC_LEN = 20
MARKED_BIT = 0x80
RESERVED_BIT = 0x40
PATH_MASK = 0x3F


def header_stack_length(frame):
    opcode = frame[BTH_OFFSET]
    length = REQUEST_OFFSET + METH_LEN + RETH_LEN
    if frame[BTH_OFFSET + 8] & (1 << TSH_BIT):
        length += TSETH_LEN
    if opcode == 0xC1:
        length += IMM_LEN
    return length


def parse_line(line):
    fields = line.split()
    if len(fields) != 6:
        raise ValueError("expected 6 fields, found %d" % len(fields))
    cycle, instance, direction, plane, flags, data = fields
    if direction not in DIRECTIONS:
        raise ValueError("direction %r is neither tx nor rx" % direction)
    if flags != "-" and not set(flags) <= set("tecb"):
        raise ValueError("unknown flags %r" % flags)
    if len(data) % 2:
        raise ValueError("odd number of hex digits")
    return {
        "cycle": int(cycle),
        "instance": instance,
        "direction": direction,
        "plane": int(plane),
        "flags": "" if flags == "-" else flags,
        "frame": bytes.fromhex(data),
    }


def check_frame(record, trimmed_dscp, scapy):
    """Return (problems, trimmed) for one frame."""
    Ether, IPv6, UDP, BTH = scapy
    frame = record["frame"]
    problems = []
    if len(frame) < REQUEST_OFFSET:
        return ["frame of %d bytes is shorter than the BTH" % len(frame)], False

    packet = Ether(frame)
    if packet.type != ETHERTYPE_IPV6:
        return ["EtherType %#06x is not IPv6" % packet.type], False
    if IPv6 not in packet:
        return ["no IPv6 header"], False
    ip = packet[IPv6]
    if ip.version != 6:
        problems.append("IPv6 version %d" % ip.version)
    if ip.nh != 17:
        return problems + ["IPv6 next header %d is not UDP" % ip.nh], False
    udp = packet[UDP]
    if udp.dport != ROCE_PORT:
        return problems + ["UDP destination port %d is not %d" % (udp.dport, ROCE_PORT)], False
    if BTH not in packet:
        return problems + ["no BTH"], False
    if udp.chksum != 0:
        problems.append("UDP checksum %#06x is not zero" % udp.chksum)
    if udp.sport != ip.fl & 0xFFFF:
        problems.append("UDP source port %#06x differs from the flow label's entropy %#06x"
                        % (udp.sport, ip.fl & 0xFFFF))
    if udp.len != ip.plen:
        problems.append("UDP length %d differs from IPv6 payload length %d" % (udp.len, ip.plen))

    if ip.fl >> 16:
        problems.append("flow label %#07x has bits set above the entropy value" % ip.fl)

    opcode = frame[BTH_OFFSET]
    flags = frame[BTH_OFFSET + 8]
    is_data = opcode in DATA_OPCODES
    if opcode not in KNOWN_OPCODES:
        problems.append("unknown opcode %#04x" % opcode)
    if frame[BTH_OFFSET + 1] != 0 or frame[BTH_OFFSET + 4] != 0 or flags & 0x1F:
        problems.append("BTH reserved or unused bits set")
    if frame[BTH_OFFSET + 2:BTH_OFFSET + 4] != b"\xff\xff":
        problems.append("P_Key %s is not ffff" % frame[BTH_OFFSET + 2:BTH_OFFSET + 4].hex())
    if is_data and not flags & (1 << TSH_BIT):
        problems.append("data packet without the tsh bit")
    if not is_data and flags & ((1 << TSH_BIT) | (1 << RTX_BIT)):
        problems.append("tsh or rtx bit on a control packet")
    if opcode in ENDPOINT_OPCODES and frame[BTH_OFFSET + 5:BTH_OFFSET + 8] != b"\x00\x00\x02":
        problems.append("endpoint operation not sent to QP 0x000002")

    ecn = ip.tc & 0x3
    expected_ecn = ECN_ECT0 if is_data else ECN_NOT_ECT
    if ecn != expected_ecn and not (record["direction"] == "rx" and ecn == ECN_CE):
        problems.append("ECN %s on a %s packet" % (format(ecn, "02b"),
                                                   "data" if is_data else "control"))

    dscp = ip.tc >> 2
    expected_length = ETH_LEN + 40 + ip.plen
    trimmed = (trimmed_dscp is not None and dscp == trimmed_dscp) or len(frame) < expected_length
    if trimmed:
        if opcode not in DATA_OPCODES:
            problems.append("trimmed frame with control opcode %#04x" % opcode)
        elif len(frame) != header_stack_length(frame):
            problems.append("trimmed frame of %d bytes, header stack is %d"
                            % (len(frame), header_stack_length(frame)))
        if "t" not in record["flags"] and record["direction"] == "tx":
            problems.append("trimmed frame on a transmit port")
    else:
        if len(frame) != expected_length:
            problems.append("frame of %d bytes, IPv6 payload length gives %d"
                            % (len(frame), expected_length))
        computed = packet[BTH].compute_icrc(None)
        carried = frame[-ICRC_LEN:]
        if "c" in record["flags"]:
            if computed == carried:
                problems.append("frame corrupted by the fabric still has a good ICRC")
        elif computed != carried:
            problems.append("ICRC %s, scapy computes %s" % (carried.hex(), computed.hex()))
    if "t" in record["flags"] and not trimmed:
        problems.append("frame trimmed by the fabric is not detected as trimmed")
    return problems, trimmed


class ReflectCheck:
    """Data frames received per instance, and the SACKs each instance sends."""

    def __init__(self):
        self.received = {}
        self.marked = {}
        self.sacks = 0
        self.unseen = 0

    def observe(self, record, trimmed):
        """Return the problems of one frame; records must come in cycle order."""
        frame = record["frame"]
        opcode = frame[BTH_OFFSET]
        instance = record["instance"]
        problems = []
        if opcode in DATA_OPCODES and len(frame) > METH_PATH_BYTE:
            usable = not trimmed and "c" not in record["flags"]
            # the fabric corrupts one byte anywhere behind the BTH, METH included
            if "c" not in record["flags"] and frame[METH_PATH_BYTE] & ~PATH_MASK & 0xFF:
                problems.append("METH byte 6 reserved bits set")
            if record["direction"] == "rx" and usable:
                key = (int.from_bytes(frame[UDP_OFFSET:UDP_OFFSET + 2], "big"),
                       frame[METH_PATH_BYTE] & PATH_MASK)
                self.received.setdefault(instance, set()).add(key)
                if frame[IPV6_OFFSET + 1] >> 4 & 0x3 == ECN_CE:
                    self.marked.setdefault(instance, set()).add(key)
        if opcode == SACK_OPCODE and record["direction"] == "tx":
            if len(frame) < REQUEST_OFFSET + SETH_LEN + CC_LEN:
                return problems + ["SACK of %d bytes is shorter than SETH and CC_STATE"
                                   % len(frame)]
            self.sacks += 1
            flags = frame[CC_MARK_OFFSET]
            key = (int.from_bytes(frame[CC_REFLECT_OFFSET:CC_REFLECT_OFFSET + 2], "big"),
                   flags & PATH_MASK)
            marked = bool(flags & MARKED_BIT)
            if flags & RESERVED_BIT:
                problems.append("CC_STATE byte 11 bit 6 set")
            stamp = frame[CC_TS_OFFSET:CC_TS_OFFSET + 8]
            # a SACK before any data of the QP (a probe's answer) reflects nothing
            if key == (0, 0) and not marked and not any(stamp):
                self.unseen += 1
            elif marked and key not in self.marked.get(instance, ()):
                problems.append("SACK reflects entropy %#06x path %d as marked, no marked "
                                "data frame with them reached %s" % (key[0], key[1], instance))
            elif not marked and key not in self.received.get(instance, ()):
                problems.append("SACK reflects entropy %#06x path %d, no data frame with "
                                "them reached %s" % (key[0], key[1], instance))
        return problems


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("dump", help="frame dump written by the testbench")
    parser.add_argument("--trimmed-dscp", type=int, default=None,
                        help="DSCP codepoint of trimmed frames")
    parser.add_argument("--reflect", action="store_true",
                        help="check the path and entropy value reflected in SACKs")
    parser.add_argument("--max-report", type=int, default=20,
                        help="failing frames reported in full")
    args = parser.parse_args()

    try:
        from scapy.layers.l2 import Ether
        from scapy.layers.inet6 import IPv6
        from scapy.layers.inet import UDP
        from scapy.contrib.roce import BTH
    except ImportError as error:
        print("check_frames: scapy is not available: %s" % error)
        return EXIT_TOOL

    try:
        with open(args.dump) as dump:
            lines = dump.readlines()
    except OSError as error:
        print("check_frames: cannot read %s: %s" % (args.dump, error))
        return EXIT_INPUT

    records = []
    for number, line in enumerate(lines, 1):
        text = line.strip()
        if not text or text.startswith("#"):
            continue
        try:
            records.append((number, parse_line(text)))
        except ValueError as error:
            print("check_frames: %s line %d does not parse: %s" % (args.dump, number, error))
            return EXIT_INPUT
    if not records:
        print("check_frames: %s holds no frames" % args.dump)
        return EXIT_INPUT

    failures = 0
    counts = {"frames": 0, "trimmed": 0, "corrupted": 0, "icrc checked": 0}
    reflect = ReflectCheck() if args.reflect else None
    if reflect:
        records.sort(key=lambda item: item[1]["cycle"])
    for number, record in records:
        problems, trimmed = check_frame(record, args.trimmed_dscp, (Ether, IPv6, UDP, BTH))
        if reflect:
            problems += reflect.observe(record, trimmed)
        counts["frames"] += 1
        if trimmed:
            counts["trimmed"] += 1
        elif "c" in record["flags"]:
            counts["corrupted"] += 1
        else:
            counts["icrc checked"] += 1
        if problems:
            failures += 1
            if failures <= args.max_report:
                print("check_frames: line %d (cycle %d, %s %s plane %d): %s"
                      % (number, record["cycle"], record["instance"], record["direction"],
                         record["plane"], "; ".join(problems)))

    if reflect:
        counts["SACKs reflecting"] = reflect.sacks - reflect.unseen
        counts["SACKs before data"] = reflect.unseen
    summary = ", ".join("%s %d" % item for item in counts.items())
    if failures:
        print("check_frames: %d of %d frames FAILED (%s)" % (failures, len(records), summary))
        return EXIT_FRAME
    print("check_frames: all %d frames passed (%s)" % (len(records), summary))
    return 0


if __name__ == "__main__":
    sys.exit(main())

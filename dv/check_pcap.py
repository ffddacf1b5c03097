#!/usr/bin/env python3
"""Check the framing of every frame in a link capture against the interface document."""

import argparse
import struct
import sys

from scapy.all import IP, UDP, Ether, PcapReader, raw

DATA_OPCODES = {0x01, 0x02, 0x03, 0x04}
ACK_OPCODE = 0x10
MAX_MTU = 4096


def parse_mac(text):
    text = text.replace(":", "").lower()
    return ":".join(text[i:i + 2] for i in range(0, 12, 2))


def parse_ip(text):
    if "." in text:
        return text
    value = int(text, 16)
    return ".".join(str((value >> shift) & 0xFF) for shift in (24, 16, 8, 0))


def header_checksum_ok(header):
    total = 0
    for (word,) in struct.iter_unpack("!H", header):
        total += word
    while total > 0xFFFF:
        total = (total & 0xFFFF) + (total >> 16)
    return total == 0xFFFF


def check_frame(index, frame, args, problems, counts):
    data = raw(frame)

    def fail(text):
        problems.append(f"frame {index}: {text}")

    if Ether not in frame or frame[Ether].type != 0x0800:
        fail("not Ethernet II with EtherType 0x0800")
        return
    if frame[Ether].dst != args.dst_mac or frame[Ether].src != args.src_mac:
        fail(f"MACs {frame[Ether].src} -> {frame[Ether].dst}")
    if IP not in frame:
        fail("no IPv4 header")
        return
    ip = frame[IP]
    if ip.version != 4 or ip.ihl != 5:
        fail(f"IPv4 version {ip.version} IHL {ip.ihl}")
        return
    if not header_checksum_ok(data[14:34]):
        fail(f"IPv4 header checksum 0x{ip.chksum:04x} is wrong")
    rebuilt = IP(raw(ip)[:20])
    del rebuilt.chksum
    if IP(raw(rebuilt)).chksum != ip.chksum:
        fail("IPv4 checksum differs from scapy's")
    if ip.len != len(data) - 14:
        fail(f"IPv4 total length {ip.len} for {len(data) - 14} bytes after Ethernet")
    if ip.tos != 0 or ip.id != 0 or ip.flags != "DF" or ip.frag != 0 or ip.ttl != 64:
        fail(f"IPv4 tos {ip.tos} id {ip.id} flags {ip.flags} frag {ip.frag} ttl {ip.ttl}")
    if ip.proto != 17 or UDP not in frame:
        fail(f"IPv4 protocol {ip.proto}")
        return
    if ip.src != args.src_ip or ip.dst != args.dst_ip:
        fail(f"IPv4 {ip.src} -> {ip.dst}")
    udp = frame[UDP]
    if udp.dport != args.udp_port:
        fail(f"UDP destination port {udp.dport}")
    if not 0xC000 <= udp.sport <= 0xCFFF:
        fail(f"UDP source port 0x{udp.sport:04x} is not 0xC000 + QPN")
    if udp.len != ip.len - 20:
        fail(f"UDP length {udp.len} for IPv4 total length {ip.len}")
    if udp.chksum != 0:
        fail(f"UDP checksum 0x{udp.chksum:04x}, expected zero")
    payload = data[42:]
    if len(payload) != udp.len - 8:
        fail(f"{len(payload)} bytes after the UDP header, UDP length says {udp.len - 8}")
        return
    if len(payload) < 16:
        fail(f"UDP payload of {len(payload)} bytes has no transport header")
        return
    opcode = payload[0]
    if opcode in DATA_OPCODES:
        counts["data"] += 1
        if len(payload) - 16 > MAX_MTU:
            fail(f"data payload of {len(payload) - 16} bytes exceeds the largest MTU")
        if opcode in (0x01, 0x02) and len(payload) - 16 not in (256, 512, 1024, 2048, 4096):
            fail(f"FIRST or MIDDLE packet with {len(payload) - 16} bytes, not a full MTU")
    elif opcode == ACK_OPCODE:
        counts["ack"] += 1
        if len(payload) != 24:
            fail(f"ACK with a UDP payload of {len(payload)} bytes")
    else:
        fail(f"opcode 0x{opcode:02x}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("pcap")
    parser.add_argument("--frames", type=int, required=True, help="frames the link model counted")
    parser.add_argument("--src-mac", required=True)
    parser.add_argument("--dst-mac", required=True)
    parser.add_argument("--src-ip", required=True)
    parser.add_argument("--dst-ip", required=True)
    parser.add_argument("--udp-port", type=int, required=True)
    args = parser.parse_args()
    args.src_mac = parse_mac(args.src_mac)
    args.dst_mac = parse_mac(args.dst_mac)
    args.src_ip = parse_ip(args.src_ip)
    args.dst_ip = parse_ip(args.dst_ip)

    problems = []
    counts = {"data": 0, "ack": 0}
    frames = 0
    with PcapReader(args.pcap) as reader:
        if reader.linktype != 1:
            print(f"{args.pcap}: link type {reader.linktype}, expected Ethernet")
            return 1
        for frame in reader:
            frames += 1
            check_frame(frames, frame, args, problems, counts)
    if frames != args.frames:
        problems.append(f"{frames} frames in the file, the link counted {args.frames}")
    if frames == 0:
        problems.append("no frame in the file")
    for text in problems[:20]:
        print(f"{args.pcap}: {text}")
    if problems:
        print(f"{args.pcap}: FAIL, {len(problems)} problems in {frames} frames")
        return 1
    print(f"{args.pcap}: {frames} frames ({counts['data']} data, {counts['ack']} ACK) framed correctly")
    return 0


if __name__ == "__main__":
    sys.exit(main())

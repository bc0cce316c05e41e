#!/usr/bin/env python3
# =============================================================================
# gen_rx_cases.py : malformed and boundary receive frames built with scapy
# =============================================================================
#
# Writes rx_cases.txt beside this script: one frame per line, the expected
# outcome first ("host REASON", "drop runt", "drop oversize", "drop ipcsum"),
# then the frame without its FCS in hex. The testbench appends the FCS.
# Addresses are those the testbench gives session 0 on port 0.

import os

from scapy.all import ARP, ICMP, IP, TCP, UDP, Dot1Q, Ether, IPOption_NOP, Raw

ENGINE_MAC = "02:00:5e:10:00:00"
VENUE_MAC = "02:00:5e:20:00:80"
ENGINE_IP = "10.0.1.0"
VENUE_IP = "192.168.0.7"
ENGINE_PORT = 40000
VENUE_PORT = 9000

# Host receive reasons of the shared package
ARP_REASON = 1
ICMP_REASON = 2
FRAGMENT = 3
IP_OPTIONS = 4
NON_TCP = 5
UNMATCHED = 6


def to_engine():
    return Ether(src=VENUE_MAC, dst=ENGINE_MAC)


def session_tcp(**kwargs):
    return TCP(sport=VENUE_PORT, dport=ENGINE_PORT, flags="PA", seq=1, ack=1, **kwargs)


def pad_to(frame, length):
    raw = bytes(frame)
    return raw + bytes(length - len(raw)) if len(raw) < length else raw


def ip_bad_checksum():
    pkt = to_engine() / IP(src=VENUE_IP, dst=ENGINE_IP) / session_tcp() / Raw(b"\x00\x03\x48")
    raw = bytearray(bytes(pkt))
    raw[14 + 10] ^= 0x01
    return bytes(raw)


def sized(total_without_fcs, tagged):
    head = to_engine()
    if tagged:
        head = head / Dot1Q(vlan=77)
    base = head / IP(src=VENUE_IP, dst=ENGINE_IP) / UDP(sport=5000, dport=5001)
    fill = total_without_fcs - len(bytes(base))
    return bytes(base / Raw(bytes((i * 13) & 0xFF for i in range(fill))))


def cases():
    yield "host %d" % ARP_REASON, bytes(
        Ether(src=VENUE_MAC, dst="ff:ff:ff:ff:ff:ff")
        / ARP(op=1, hwsrc=VENUE_MAC, psrc=VENUE_IP, pdst=ENGINE_IP))
    yield "host %d" % ICMP_REASON, bytes(
        to_engine() / IP(src=VENUE_IP, dst=ENGINE_IP) / ICMP(id=7, seq=1) / Raw(b"ping" * 8))
    yield "host %d" % FRAGMENT, bytes(
        to_engine() / IP(src=VENUE_IP, dst=ENGINE_IP, flags="MF", id=99) / session_tcp()
        / Raw(b"\x00\x03\x48" * 8))
    yield "host %d" % IP_OPTIONS, bytes(
        to_engine() / IP(src=VENUE_IP, dst=ENGINE_IP, options=[IPOption_NOP()] * 4)
        / session_tcp() / Raw(b"\x00\x03\x48"))
    yield "host %d" % NON_TCP, bytes(
        to_engine() / IP(src=VENUE_IP, dst=ENGINE_IP) / UDP(sport=9000, dport=40000)
        / Raw(b"\x00\x03\x48" * 10))
    yield "host %d" % UNMATCHED, bytes(
        to_engine() / IP(src=VENUE_IP, dst=ENGINE_IP)
        / TCP(sport=VENUE_PORT, dport=ENGINE_PORT + 99, flags="S", seq=5))
    yield "host %d" % UNMATCHED, pad_to(
        to_engine() / IP(src="192.168.0.8", dst=ENGINE_IP) / session_tcp() / Raw(b"\x00"), 60)
    yield "drop ipcsum", pad_to(ip_bad_checksum(), 60)
    yield "drop runt", bytes(to_engine() / Raw(bytes(range(26))))
    yield "drop oversize", sized(1515, False)
    yield "host %d" % NON_TCP, sized(1514, False)
    yield "host %d" % NON_TCP, sized(1518, True)
    yield "drop oversize", sized(1519, True)


def main():
    here = os.path.dirname(os.path.abspath(__file__))
    with open(os.path.join(here, "rx_cases.txt"), "w") as out:
        for outcome, frame in cases():
            if outcome != "drop runt":
                frame = pad_to(frame, 60)
            out.write("%s %s\n" % (outcome, frame.hex()))


if __name__ == "__main__":
    main()

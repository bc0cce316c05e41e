#!/usr/bin/env python3
# =============================================================================
# gen_rxparse.py : receive parser frames and expected results
# =============================================================================
"""Builds frames with scapy and works out, from the frame bytes alone, what
gy_rxparse must report for each. Writes one vector file for tb_rxparse.

Record lines:
  C session enable port remote_ip local_ip remote_port local_port
  B                                   (barrier: all frames before it finish)
  F port lane4 gap fcs_good drop count byte...
  X host hit session good ip_bad tcp_bad full flags seq ack window_valid window
    pay_len opt_mss_valid opt_mss opt_ws_valid opt_ws vlan pay_count byte...
"""

import argparse
import random
import struct
import zlib

from scapy.all import ARP, ICMP, IP, TCP, UDP, Dot1Q, Ether, IPv6, Raw

# gy_host_e and gy_rxdrop_e codes
HOST_NONE, HOST_ARP, HOST_ICMP, HOST_FRAGMENT = 0, 1, 2, 3
HOST_IP_OPTIONS, HOST_NON_TCP, HOST_UNMATCHED, HOST_OTHER = 4, 5, 6, 7
DROP_NONE, DROP_RUNT, DROP_OVERSIZE, DROP_FCS = 0, 1, 2, 3

SESSIONS = 64
PORTS = 2
POS_MAX = 4095
LEN_MAX = 2047
WSCALE_MAX = 14


# ---- Reference model ---------------------------------------------------------

def ones_sum(words):
    """Ones-complement sum as an integer residue modulo 65535."""
    return sum(words) % 0xFFFF


def wire_image(frame_with_fcs, lane4):
    """Bytes in wire lanes from the sof beat: preamble tail, frame, /T/, idles."""
    image = ([0x55, 0x55, 0x55, 0xD5] if lane4 else []) + list(frame_with_fcs) + [0xFD]
    while len(image) % 8:
        image.append(0x07)
    return image


def expect(frame_with_fcs, lane4, port, cam):
    """Expected header, verdict and payload, following the specification."""
    l4 = 4 * lane4
    total = len(frame_with_fcs)
    wire = wire_image(frame_with_fcs, lane4)
    last_beat = (l4 + total) // 8
    frame_end = l4 + total

    def byte(pos):
        return wire[pos] if pos < len(wire) else 0x07

    def word(pos):
        return (byte(pos) << 8) | byte(pos + 1)

    def in_frame(pos):
        return l4 <= pos < frame_end

    def region_sum(lo, hi):
        words = []
        for pos in range(lo, hi):
            if in_frame(pos):
                value = byte(pos)
                words.append(value << 8 if (pos - lo) % 2 == 0 else value)
        return sum(words)

    vlan = total >= 14 and frame_with_fcs[12] == 0x81 and frame_with_fcs[13] == 0x00
    shift = lane4 + (1 if vlan else 0)
    o = 4 * shift
    hdr_beat = 5 if shift == 0 else 6
    window_beat = 7 if shift == 2 else 6
    full = last_beat >= hdr_beat

    result = dict(host=HOST_OTHER, hit=0, session=0, good=0, ip_bad=0, tcp_bad=0,
                  full=int(full), flags=0, seq=0, ack=0, window_valid=0, window=0,
                  pay_len=0, mss_valid=0, mss=0, ws_valid=0, ws=0, vlan=int(vlan),
                  payload=[])
    if not full:
        return result

    ether = word(12 + o)
    ver_ihl = byte(14 + o)
    ihl = ver_ihl & 0xF
    tot_len = word(16 + o)
    frag = word(20 + o)
    proto = byte(23 + o)
    ip_lo = 14 + o
    tcp_lo = ip_lo + 4 * ihl
    ip_end = min(ip_lo + tot_len, POS_MAX)
    tcp_len = (tot_len - 4 * ihl) & 0xFFFF

    key = (port, struct.unpack(">I", bytes(byte(26 + o + i) for i in range(4)))[0],
           struct.unpack(">I", bytes(byte(30 + o + i) for i in range(4)))[0],
           word(34 + o), word(36 + o))
    session = None
    for index in range(SESSIONS):
        entry = cam.get(index)
        if entry and entry[0] and entry[1:] == key:
            session = index
            break

    if ether != 0x0800:
        host = HOST_ARP if ether == 0x0806 else HOST_OTHER
    elif ver_ihl >> 4 != 4 or ihl < 5:
        host = HOST_OTHER
    elif (frag & 0x2000) or (frag & 0x1FFF):
        host = HOST_FRAGMENT
    elif ihl != 5:
        host = HOST_IP_OPTIONS
    elif proto == 1:
        host = HOST_ICMP
    elif proto != 6:
        host = HOST_NON_TCP
    elif session is None:
        host = HOST_UNMATCHED
    else:
        host = HOST_NONE

    ip_ok = region_sum(ip_lo, ip_lo + 4 * ihl) % 0xFFFF == 0
    doff = byte(46 + o) >> 4
    flags = byte(47 + o)
    tcp_len_ok = doff >= 5 and tcp_len >= 4 * doff
    pay_start = tcp_lo + 4 * doff
    deliver = host == HOST_NONE and ip_ok and tcp_len_ok
    tcp_sum = (region_sum(26 + o, 34 + o) + region_sum(tcp_lo, ip_end) + tcp_len + 6) % 0xFFFF
    tcp_ok = tcp_sum == 0
    len_ok = last_beat > hdr_beat and tcp_len_ok and ip_end + 4 <= frame_end
    tcp_class = host in (HOST_NONE, HOST_UNMATCHED)

    result.update(host=host, hit=int(host == HOST_NONE),
                  session=session if host == HOST_NONE else 0,
                  ip_bad=int(ether == 0x0800 and ver_ihl >> 4 == 4 and ihl >= 5 and not ip_ok),
                  tcp_bad=int(tcp_class and len_ok and not tcp_ok),
                  good=0,
                  flags=((flags >> 4) & 1) << 3 | (flags & 0x7),
                  seq=struct.unpack(">I", bytes(byte(38 + o + i) for i in range(4)))[0],
                  ack=struct.unpack(">I", bytes(byte(42 + o + i) for i in range(4)))[0],
                  pay_len=min(tcp_len - 4 * doff, LEN_MAX) if tcp_len_ok else 0)
    if last_beat >= window_beat:
        result.update(window_valid=1, window=word(48 + o))
    if deliver:
        result["payload"] = [byte(pos) for pos in range(pay_start, ip_end) if in_frame(pos)]

    # Option walk over the TCP header beyond 20 bytes
    if tcp_len_ok and doff > 5:
        pos = tcp_lo + 20
        end = pay_start
        limit = 8 * (last_beat + 1)
        while pos < end and pos < limit:
            kind = byte(pos)
            if kind == 0:
                break
            if kind == 1:
                pos += 1
                continue
            length = byte(pos + 1)
            if length < 2:
                break
            if kind == 2 and length == 4 and pos + 4 <= end:
                result.update(mss_valid=1, mss=word(pos + 2))
            if kind == 3 and length == 3 and pos + 3 <= end:
                result.update(ws_valid=1, ws=min(byte(pos + 2), WSCALE_MAX))
            pos += length

    result["tcp_ok"] = tcp_ok
    result["ip_ok"] = ip_ok
    result["len_ok"] = len_ok
    return result


# ---- Frame builders ------------------------------------------------------------

def rand_ip(rng):
    return "%d.%d.%d.%d" % tuple(rng.randrange(1, 255) for _ in range(4))


def rand_options(rng):
    choice = rng.randrange(8)
    if choice == 6:
        # Wrong lengths for MSS and window scale are skipped over
        return [(3, bytes([rng.randrange(16), 0])), ("NOP", None), (2, bytes([5])),
                ("MSS", rng.randrange(1 << 16))]
    if choice == 7:
        return [(2, bytes([1, 2, 3, 4])), (3, b""), ("WScale", rng.randrange(16)),
                (254, bytes(rng.randrange(256) for _ in range(rng.randrange(0, 6))))]
    if choice == 0:
        return [("MSS", rng.randrange(536, 9000)), ("NOP", None), ("WScale", rng.randrange(16)),
                ("SAckOK", b"")]
    if choice == 1:
        return [("NOP", None), ("NOP", None), ("Timestamp", (rng.randrange(1 << 32), 0))]
    if choice == 2:
        return [("MSS", rng.randrange(536, 1461)), ("SAckOK", b""),
                ("Timestamp", (rng.randrange(1 << 32), 0)), ("NOP", None),
                ("WScale", rng.randrange(16))]
    if choice == 3:
        return [("WScale", rng.randrange(16)), ("NOP", None), ("MSS", rng.randrange(1 << 16))]
    if choice == 4:
        return [("MSS", rng.randrange(1 << 16)), ("EOL", None)]
    return [("NOP", None)] * rng.randrange(1, 8) + [("MSS", rng.randrange(1 << 16))]


def tcp_frame(rng, tuple_, tagged, payload_len, options=None, flags=None):
    port, remote_ip, local_ip, remote_port, local_port = tuple_
    ether = Ether(dst="02:00:00:00:00:01", src="02:00:00:00:00:02")
    if tagged:
        ether = ether / Dot1Q(vlan=rng.randrange(4096), prio=rng.randrange(8))
    if flags is None:
        flags = rng.choice(["A", "PA", "SA", "FA", "R", "RA", "S", "PAF"])
    tcp = TCP(sport=remote_port, dport=local_port, seq=rng.randrange(1 << 32),
              ack=rng.randrange(1 << 32), window=rng.randrange(1 << 16), flags=flags,
              options=options or [])
    payload = bytes(rng.randrange(256) for _ in range(payload_len))
    return ether / IP(src=remote_ip, dst=local_ip, ttl=64, id=rng.randrange(1 << 16)) / tcp / \
        Raw(payload)


def fix_tcp_checksum(data, tagged):
    """Recomputes the TCP checksum of an untruncated IPv4 frame."""
    data = bytearray(data)
    ip_start = 14 + (4 if tagged else 0)
    ihl = data[ip_start] & 0xF
    tot_len = (data[ip_start + 2] << 8) | data[ip_start + 3]
    tcp_start = ip_start + 4 * ihl
    segment = bytes(data[tcp_start:ip_start + tot_len])
    segment = segment[:16] + b"\x00\x00" + segment[18:]
    pseudo = bytes(data[ip_start + 12:ip_start + 20]) + struct.pack(">BBH", 0, 6, len(segment))
    words = pseudo + segment + (b"\x00" if len(segment) % 2 else b"")
    total = sum(struct.unpack(">%dH" % (len(words) // 2), words))
    while total >> 16:
        total = (total & 0xFFFF) + (total >> 16)
    data[tcp_start + 16:tcp_start + 18] = struct.pack(">H", ~total & 0xFFFF)
    return bytes(data)


OPTION_PATTERNS = [
    [1, 1, 1, 1, 1, 1, 2, 4],            # MSS running past the header
    [2, 1, 2, 4, 5, 5, 1, 1],            # length 1 stops the walk
    [3, 3, 5, 2, 4, 0x12, 0x34, 0],      # both, then end of list
    [1, 1, 1, 1, 1, 3, 3, 9],            # window scale ends with the header
    [0, 2, 4, 1, 2, 3, 3, 4],            # end of list first
    [8, 2, 3, 3, 11, 1, 1, 1],           # unknown kind of length 2
    [2, 4, 0xFF, 0xFF, 3, 3, 0xFF, 0],   # scale above 14 is clamped
]


def patched_options_frame(rng, tuple_, tagged):
    data = bytearray(bytes(tcp_frame(rng, tuple_, tagged, rng.randrange(0, 30),
                                     [("NOP", None)] * 8, flags="SA")))
    ip_start = 14 + (4 if tagged else 0)
    option_start = ip_start + 20 + 20
    pattern = rng.choice(OPTION_PATTERNS + [[rng.randrange(256) for _ in range(8)]])
    data[option_start:option_start + 8] = bytes(pattern)
    return fix_tcp_checksum(data, tagged)


def pad_frame(data, rng, extra=False):
    data = bytearray(data)
    while len(data) < 60:
        data.append(0)
    if extra:
        data += bytes(rng.randrange(256) for _ in range(rng.randrange(1, 12)))
    return data


def corrupt_ip_checksum(data, tagged):
    data = bytearray(data)
    offset = 14 + (4 if tagged else 0) + 10
    data[offset] ^= 1 << random.randrange(8)
    return data


def corrupt_tcp(data, tagged, rng):
    data = bytearray(data)
    ip_start = 14 + (4 if tagged else 0)
    ihl = data[ip_start] & 0xF
    tot_len = (data[ip_start + 2] << 8) | data[ip_start + 3]
    start = ip_start + 4 * ihl
    index = rng.randrange(start, ip_start + tot_len)
    data[index] ^= 1 << rng.randrange(8)
    return data


def build(rng, count):
    cam = {}
    lines = []
    tuples = []
    for session in range(SESSIONS):
        tuple_ = (rng.randrange(PORTS), struct.unpack(">I", bytes(rng.randrange(1, 255)
                  for _ in range(4)))[0], struct.unpack(">I", bytes(rng.randrange(1, 255)
                  for _ in range(4)))[0], rng.randrange(1, 65536), rng.randrange(1, 65536))
        enable = 0 if session % 13 == 5 else 1
        if session % 16 == 9:
            # Same tuple as a lower session, which wins
            tuple_ = tuples[session - 7]
        cam[session] = (enable,) + tuple_
        tuples.append(tuple_)
        lines.append("C %d %d %d %08x %08x %04x %04x" % ((session, enable) + tuple_))
    lines.append("B")

    def dotted(value):
        return "%d.%d.%d.%d" % tuple(struct.pack(">I", value))

    def hit_tuple():
        session = rng.choice([s for s in range(SESSIONS) if cam[s][0]])
        port, rip, lip, rport, lport = tuples[session]
        return port, (port, dotted(rip), dotted(lip), rport, lport)

    def payload_len():
        pick = rng.randrange(10)
        if pick < 3:
            return 0
        if pick < 7:
            return rng.randrange(1, 64)
        if pick < 9:
            return rng.randrange(64, 400)
        return rng.randrange(400, 1461)

    for n in range(count):
        if n == count // 2:
            # Rewrite a few entries halfway, with every port idle
            lines.append("B")
            for session in rng.sample(range(SESSIONS), 8):
                tuple_ = (rng.randrange(PORTS),) + tuples[session][1:]
                enable = rng.randrange(4) != 0
                cam[session] = (int(enable),) + tuple_
                tuples[session] = tuple_
                lines.append("C %d %d %d %08x %08x %04x %04x" % ((session, int(enable)) + tuple_))
            lines.append("B")

        kind = rng.randrange(100)
        tagged = rng.randrange(4) == 0
        lane4 = rng.randrange(2)
        gap = rng.choice([0, 1, 1, 1, 2, 3, 5])
        fcs_good = 1
        drop = DROP_NONE
        port, tuple_ = hit_tuple()
        extra = rng.randrange(8) == 0
        if kind < 40:
            data = bytes(tcp_frame(rng, tuple_, tagged, payload_len()))
        elif kind < 44:
            data = patched_options_frame(rng, tuple_, tagged)
        elif kind < 48:
            options = rand_options(rng)
            data = bytes(tcp_frame(rng, tuple_, tagged, rng.choice([0, 0, 5, 40]), options,
                                   flags=rng.choice(["SA", "A", "PA"])))
        elif kind < 54:
            data = corrupt_ip_checksum(bytes(tcp_frame(rng, tuple_, tagged, payload_len())), tagged)
        elif kind < 60:
            data = corrupt_tcp(bytes(tcp_frame(rng, tuple_, tagged, rng.randrange(1, 300))),
                               tagged, rng)
        elif kind < 66:
            miss = rng.randrange(3)
            if miss == 0:
                tuple_ = (port, rand_ip(rng), rand_ip(rng), rng.randrange(65536),
                          rng.randrange(65536))
            elif miss == 1:
                port = 1 - port
            else:
                session = rng.choice([s for s in range(SESSIONS) if not cam[s][0]] or [0])
                port, rip, lip, rport, lport = tuples[session]
                tuple_ = (port, dotted(rip), dotted(lip), rport, lport)
            data = bytes(tcp_frame(rng, tuple_, tagged, payload_len()))
        elif kind < 78:
            ether = Ether(dst="ff:ff:ff:ff:ff:ff", src="02:00:00:00:00:02")
            if tagged:
                ether = ether / Dot1Q(vlan=7)
            host_kind = rng.randrange(7)
            _, remote_ip, local_ip, remote_port, local_port = tuple_
            if host_kind == 0:
                packet = ether / ARP(psrc=remote_ip, pdst=local_ip)
            elif host_kind == 1:
                packet = ether / IP(src=remote_ip, dst=local_ip) / ICMP() / Raw(b"x" * rng.randrange(40))
            elif host_kind == 2:
                packet = ether / IP(src=remote_ip, dst=local_ip) / UDP(sport=remote_port, dport=local_port) / \
                    Raw(b"u" * rng.randrange(60))
            elif host_kind == 3:
                packet = ether / IP(src=remote_ip, dst=local_ip, flags="MF") / \
                    TCP(sport=remote_port, dport=local_port) / Raw(b"f" * 30)
            elif host_kind == 4:
                packet = ether / IP(src=remote_ip, dst=local_ip, frag=rng.randrange(1, 100)) / \
                    Raw(b"g" * 40)
            elif host_kind == 5:
                packet = ether / IP(src=remote_ip, dst=local_ip,
                                    options=b"\x01" * (4 * rng.randrange(1, 10))) / \
                    TCP(sport=remote_port, dport=local_port) / Raw(b"o" * 20)
            else:
                packet = ether / IPv6() / UDP() / Raw(b"6" * 10)
            data = bytes(packet)
        elif kind < 84:
            # Cut short of its IP total length
            full = bytes(tcp_frame(rng, tuple_, tagged, rng.randrange(20, 300)))
            data = full[:rng.randrange(14, len(full))]
        elif kind < 88:
            full = bytes(tcp_frame(rng, tuple_, tagged, rng.randrange(0, 40)))
            data = full[:rng.randrange(1, 60)]
            drop = DROP_RUNT
            fcs_good = 0
        elif kind < 94:
            data = bytes(tcp_frame(rng, tuple_, tagged, payload_len()))
            fcs_good = 0
            drop = DROP_FCS
        else:
            # Lengths that do not add up: data offset below 5 or a short total length
            data = bytearray(bytes(tcp_frame(rng, tuple_, tagged, rng.randrange(0, 100))))
            ip_start = 14 + (4 if tagged else 0)
            if rng.randrange(2):
                data[ip_start + 32] = rng.randrange(0, 5) << 4
            else:
                short = rng.randrange(20, 40)
                data[ip_start + 2:ip_start + 4] = struct.pack(">H", short)
            data = bytes(data)

        if drop != DROP_RUNT:
            data = pad_frame(data, rng, extra)
        fcs = zlib.crc32(bytes(data)) & 0xFFFFFFFF
        if not fcs_good:
            fcs ^= 1 << rng.randrange(32)
        framed = list(data) + list(struct.pack("<I", fcs))

        exp = expect(framed, lane4, port, cam)
        exp["good"] = int(fcs_good and exp["len_ok"] and exp["host"] == HOST_NONE
                          and exp["ip_ok"] and exp["tcp_ok"])
        lines.append("F %d %d %d %d %d %d %s" % (port, lane4, gap, fcs_good, drop, len(framed),
                                                 " ".join("%02x" % b for b in framed)))
        lines.append(
            "X %d %d %d %d %d %d %d %d %08x %08x %d %04x %d %d %04x %d %d %d %d %s" % (
                exp["host"], exp["hit"], exp["session"], exp["good"], exp["ip_bad"],
                exp["tcp_bad"], exp["full"], exp["flags"], exp["seq"], exp["ack"],
                exp["window_valid"], exp["window"], exp["pay_len"], exp["mss_valid"],
                exp["mss"], exp["ws_valid"], exp["ws"], exp["vlan"], len(exp["payload"]),
                " ".join("%02x" % b for b in exp["payload"])))
    lines.append("B")
    return lines


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--frames", type=int, default=2000)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    random.seed(args.seed)
    lines = build(rng, args.frames)
    with open(args.out, "w", encoding="ascii") as handle:
        handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()

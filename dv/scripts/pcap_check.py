#!/usr/bin/python3
"""Decode every capture under a folder with tshark and check each frame."""

import os
import struct
import subprocess
import sys

PREFS = [
    "-o", "eth.fcs:Always",
    "-o", "eth.check_fcs:TRUE",
    "-o", "ip.check_checksum:TRUE",
    "-o", "udp.check_checksum:TRUE",
]

FIELDS = [
    "frame.number",
    "eth.fcs.status",
    "ip.checksum.status",
    "udp.checksum.status",
    "ptp.v2.messagetype",
    "ptp.v2.majorsdoid",
    "ptp.v2.versionptp",
    "ptp.v2.minorversionptp",
    "ptp.v2.messagelength",
    "ptp.v2.domainnumber",
    "ptp.v2.minorsdoid",
    "ptp.v2.flags",
    "ptp.v2.correction.ns",
    "ptp.v2.correction.subns",
    "ptp.v2.clockidentity",
    "ptp.v2.sourceportid",
    "ptp.v2.sequenceid",
    "ptp.v2.sdr.origintimestamp.seconds",
    "ptp.v2.sdr.origintimestamp.nanoseconds",
    "ptp.v2.fu.preciseorigintimestamp.seconds",
    "ptp.v2.fu.preciseorigintimestamp.nanoseconds",
    "ptp.v2.pdrq.origintimestamp.seconds",
    "ptp.v2.pdrq.origintimestamp.nanoseconds",
    "ptp.v2.pdrs.requestreceipttimestamp.seconds",
    "ptp.v2.pdrs.requestreceipttimestamp.nanoseconds",
    "ptp.v2.pdrs.requestingportidentity",
    "ptp.v2.pdrs.requestingsourceportid",
    "ptp.v2.pdfu.responseorigintimestamp.seconds",
    "ptp.v2.pdfu.responseorigintimestamp.nanoseconds",
    "ptp.v2.pdfu.requestingportidentity",
    "ptp.v2.pdfu.requestingsourceportid",
    "ptp.v2.an.grandmasterclockidentity",
    "ptp.v2.an.localstepsremoved",
    "ptp.v2.an.pathsequence",
    "ptp.as.fu.cumulativeScaledRateOffset",
    "ptp.v2.sig.targetportidentity",
    "ptp.v2.sig.targetportid",
    "_ws.malformed",
    "_ws.expert.severity",
]

EXPERT_ERROR = 0x00800000

TIMESTAMP_FIELDS = {
    0x0: "ptp.v2.sdr.origintimestamp",
    0x8: "ptp.v2.fu.preciseorigintimestamp",
    0x2: "ptp.v2.pdrq.origintimestamp",
    0x3: "ptp.v2.pdrs.requestreceipttimestamp",
    0xA: "ptp.v2.pdfu.responseorigintimestamp",
}


def read_pcap(path):
    """Return the frames of a libpcap file as byte strings."""
    with open(path, "rb") as handle:
        data = handle.read()
    if len(data) < 24:
        raise ValueError("short global header")
    magic = data[:4]
    if magic in (b"\xd4\xc3\xb2\xa1", b"\x4d\x3c\xb2\xa1"):
        order = "<"
    elif magic in (b"\xa1\xb2\xc3\xd4", b"\xa1\xb2\x3c\x4d"):
        order = ">"
    else:
        raise ValueError("not a libpcap file")
    linktype = struct.unpack(order + "I", data[20:24])[0]
    if linktype != 1:
        raise ValueError("linktype %d is not Ethernet" % linktype)
    frames = []
    position = 24
    while position + 16 <= len(data):
        incl_len = struct.unpack(order + "I", data[position + 8:position + 12])[0]
        position += 16
        frames.append(data[position:position + incl_len])
        position += incl_len
    if position != len(data):
        raise ValueError("truncated record")
    return frames


def locate_ptp(frame):
    """Find the PTP message in a frame; return (offset, is_udp, is_ipv4)."""
    position = 12
    ethertype = struct.unpack(">H", frame[position:position + 2])[0]
    tags = 0
    while ethertype in (0x8100, 0x88A8) and tags < 2:
        position += 4
        tags += 1
        ethertype = struct.unpack(">H", frame[position:position + 2])[0]
    position += 2
    if ethertype == 0x88F7:
        return position, False, False
    if ethertype == 0x0800:
        udp = position + 4 * (frame[position] & 0x0F)
        return udp + 8, True, True
    if ethertype == 0x86DD:
        return position + 48, True, False
    return None, False, False


def number(text):
    return int(text, 0)


def expected_fields(frame):
    """Field values read straight from the frame bytes."""
    offset, is_udp, is_ipv4 = locate_ptp(frame)
    if offset is None:
        return None
    ptp = frame[offset:]
    fields = {
        "ptp.v2.messagetype": ptp[0] & 0x0F,
        "ptp.v2.majorsdoid": ptp[0] >> 4,
        "ptp.v2.versionptp": ptp[1] & 0x0F,
        "ptp.v2.minorversionptp": ptp[1] >> 4,
        "ptp.v2.messagelength": struct.unpack(">H", ptp[2:4])[0],
        "ptp.v2.domainnumber": ptp[4],
        "ptp.v2.minorsdoid": ptp[5],
        "ptp.v2.flags": struct.unpack(">H", ptp[6:8])[0],
        "ptp.v2.clockidentity": struct.unpack(">Q", ptp[20:28])[0],
        "ptp.v2.sourceportid": struct.unpack(">H", ptp[28:30])[0],
        "ptp.v2.sequenceid": struct.unpack(">H", ptp[30:32])[0],
    }
    correction = struct.unpack(">q", ptp[8:16])[0]
    message_type = ptp[0] & 0x0F
    two_step_sync = message_type == 0x0 and fields["ptp.v2.flags"] & 0x0200
    if message_type in TIMESTAMP_FIELDS and not two_step_sync:
        name = TIMESTAMP_FIELDS[message_type]
        fields[name + ".seconds"] = int.from_bytes(ptp[34:40], "big")
        fields[name + ".nanoseconds"] = struct.unpack(">I", ptp[40:44])[0]
    if message_type in (0x3, 0xA):
        prefix = "ptp.v2.pdrs" if message_type == 0x3 else "ptp.v2.pdfu"
        fields[prefix + ".requestingportidentity"] = struct.unpack(">Q", ptp[44:52])[0]
        fields[prefix + ".requestingsourceportid"] = struct.unpack(">H", ptp[52:54])[0]
    if message_type == 0xB:
        fields["ptp.v2.an.grandmasterclockidentity"] = struct.unpack(">Q", ptp[53:61])[0]
        fields["ptp.v2.an.localstepsremoved"] = struct.unpack(">H", ptp[61:63])[0]
    if message_type == 0xB and len(ptp) >= 68 and ptp[64:66] == b"\x00\x08":
        count = min(struct.unpack(">H", ptp[66:68])[0], fields["ptp.v2.messagelength"] - 68) // 8
        fields["ptp.v2.an.pathsequence"] = [int.from_bytes(ptp[68 + 8 * i:76 + 8 * i], "big")
                                            for i in range(max(count, 0))]
    if message_type == 0xC:
        fields["ptp.v2.sig.targetportidentity"] = struct.unpack(">Q", ptp[34:42])[0]
        fields["ptp.v2.sig.targetportid"] = struct.unpack(">H", ptp[42:44])[0]
    if message_type == 0x8 and not is_udp and len(ptp) >= 58:
        fields["ptp.as.fu.cumulativeScaledRateOffset"] = struct.unpack(">i", ptp[54:58])[0]
    udp_zero = False
    if is_udp and is_ipv4:
        udp_zero = frame[offset - 2:offset] == b"\x00\x00"
    return fields, correction, is_udp, is_ipv4, udp_zero


def check_frame(frame, decoded):
    """Return a list of faults of one frame."""
    faults = []
    expected = expected_fields(frame)
    if expected is None:
        return ["not a PTP frame"]
    fields, correction, is_udp, is_ipv4, udp_zero = expected

    # Dissector health
    if decoded.get("_ws.malformed"):
        faults.append("malformed")
    for severity in decoded.get("_ws.expert.severity", "").split(","):
        if severity and number(severity) >= EXPERT_ERROR:
            faults.append("expert error")
            break
    if decoded.get("ptp.v2.messagetype", "") == "":
        return faults + ["not decoded as PTP"]

    # Checksums and FCS
    if decoded.get("eth.fcs.status") != "1":
        faults.append("FCS status %r" % decoded.get("eth.fcs.status"))
    if is_ipv4 and decoded.get("ip.checksum.status") != "1":
        faults.append("IPv4 checksum status %r" % decoded.get("ip.checksum.status"))
    if is_udp and not udp_zero and decoded.get("udp.checksum.status") != "1":
        faults.append("UDP checksum status %r" % decoded.get("udp.checksum.status"))

    # Field values against the raw bytes
    for name, value in fields.items():
        text = decoded.get(name, "")
        if isinstance(value, list):
            entries = [number(item) for item in text.split(",") if item]
            if entries != value:
                faults.append("%s holds %d entries, frame %d" % (name, len(entries), len(value)))
            continue
        if text == "":
            faults.append("%s not decoded" % name)
            continue
        decoded_value = number(text.split(",")[0])
        if name.endswith("nanoseconds"):
            decoded_value %= 1 << 32
        if decoded_value != value:
            faults.append("%s is %s, frame holds %d" % (name, text, value))
    correction_ns = decoded.get("ptp.v2.correction.ns", "")
    correction_subns = decoded.get("ptp.v2.correction.subns", "")
    if correction_ns == "" or correction_subns == "":
        faults.append("correctionField not decoded")
    else:
        decoded_units = number(correction_ns) * 65536 + round(float(correction_subns) * 65536)
        if decoded_units != correction:
            faults.append("correctionField %s + %s ns, frame holds %d / 2^16 ns"
                          % (correction_ns, correction_subns, correction))
    return faults


def check_file(path):
    """Check one capture; return (frames, faults)."""
    try:
        frames = read_pcap(path)
    except (OSError, ValueError) as error:
        return 0, ["%s: %s" % (path, error)]
    command = ["tshark", "-n", "-r", path] + PREFS + ["-T", "fields", "-E", "separator=/t",
                                                       "-E", "occurrence=a",
                                                       "-E", "aggregator=,"]
    for field in FIELDS:
        command += ["-e", field]
    result = subprocess.run(command, capture_output=True, text=True, check=False)
    if result.returncode != 0:
        return len(frames), ["%s: tshark failed: %s" % (path, result.stderr.strip())]
    rows = [line.split("\t") for line in result.stdout.splitlines()]
    if len(rows) != len(frames):
        return len(frames), ["%s: tshark shows %d frames, file holds %d"
                             % (path, len(rows), len(frames))]
    faults = []
    for index, (frame, row) in enumerate(zip(frames, rows), start=1):
        decoded = dict(zip(FIELDS, row + [""] * (len(FIELDS) - len(row))))
        for fault in check_frame(frame, decoded):
            faults.append("%s frame %d: %s" % (path, index, fault))
    return len(frames), faults


def main():
    if len(sys.argv) != 2:
        print("usage: pcap_check.py FOLDER")
        return 2
    folder = sys.argv[1]

    # Collect captures
    paths = []
    for root, _, names in os.walk(folder):
        paths += [os.path.join(root, name) for name in names if name.endswith(".pcap")]
    paths.sort()
    if not paths:
        print("pcap_check: no pcap file under %s" % folder)
        return 1

    # Check every file
    total_frames = 0
    total_faults = 0
    for path in paths:
        frames, faults = check_file(path)
        total_frames += frames
        total_faults += len(faults)
        print("pcap_check: %s: %d frames, %d faults" % (path, frames, len(faults)))
        for fault in faults[:20]:
            print("  " + fault)
    print("pcap_check: %d files, %d frames, %d faults" % (len(paths), total_frames, total_faults))

    # Captures that hold no frame at all check nothing
    if total_frames == 0:
        print("pcap_check: no frame in any capture under %s" % folder)
        return 1
    return 0 if total_faults == 0 else 1


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Decode the MAC Control frames the block received with Scapy and tshark and compare them
with the test's own reading."""

import argparse
import sys
from pathlib import Path

from pfc_pcap import CLASSES, CheckError, clock_of, print_problems, read_rows, require_tools, to_pcap, tshark_fields

PFC_OPCODE = 0x0101
PAUSE_OPCODE = 0x0001


def read_expected(path):
    frames = []
    for fields in read_rows(path, 4 + CLASSES):
        frames.append({"clock": int(fields[0]), "opcode": int(fields[2], 16),
                       "cev": int(fields[3], 16), "times": [int(value) for value in fields[4:]]})
    return frames


def reading(opcode, cev, times, pause_time):
    # the fields the block acts on, as the specification reads them
    if opcode == PAUSE_OPCODE:
        return (opcode, 0xFF, [pause_time] * CLASSES)
    if opcode == PFC_OPCODE:
        return (opcode, cev & 0xFF, list(times))
    return (opcode, None, None)


def decode_scapy(pcap):
    from scapy.contrib.mac_control import MACControlClassBasedFlowControl, MACControlPause
    from scapy.utils import rdpcap

    frames = []
    for packet in rdpcap(str(pcap)):
        clock = clock_of(packet.time)
        if packet.haslayer(MACControlClassBasedFlowControl):
            pfc = packet[MACControlClassBasedFlowControl]
            cev = sum(getattr(pfc, f"c{i}_enabled") << i for i in range(CLASSES))
            times = [getattr(pfc, f"c{i}_pause_time") for i in range(CLASSES)]
            frames.append((clock,) + reading(PFC_OPCODE, cev, times, 0))
        elif packet.haslayer(MACControlPause):
            frames.append((clock,) + reading(PAUSE_OPCODE, 0, [], packet[MACControlPause].pause_time))
        else:
            frames.append((clock, None, None, None))
    return frames


def decode_tshark(pcap):
    fields = ["frame.time_epoch", "macc.opcode", "macc.cbfc.enbv", "macc.pause_time"]
    fields += [f"macc.cbfc.pause_time.c{i}" for i in range(CLASSES)]
    frames = []
    for index, values in enumerate(tshark_fields(pcap, fields), 1):
        try:
            opcode = int(values[1], 16) if values[1] else None
            cev = int(values[2], 16) if values[2] else 0
            pause_time = int(values[3]) if values[3] else 0
            times = [int(value) if value else 0 for value in values[4:]]
        except ValueError as error:
            raise CheckError(f"tshark: cannot parse frame {index}: '{','.join(values)}' ({error})")
        frames.append((clock_of(values[0]),) + reading(opcode, cev, times, pause_time))
    return frames


def compare(decoder, frames, expected):
    problems = []
    if len(frames) != len(expected):
        problems.append(f"{decoder}: {len(frames)} frames decoded, {len(expected)} expected")
    for frame, want in zip(frames, expected):
        wanted = (want["clock"],) + reading(want["opcode"], want["cev"], want["times"], want["times"][0])
        if frame != wanted:
            problems.append(f"{decoder}: frame at clock {want['clock']} reads {frame[1:]}, the test read {wanted[1:]}")
    return problems


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("dump", type=Path, help="text2pcap hex dump written by the testbench")
    args = parser.parse_args()
    expected_path = Path(str(args.dump) + ".expected")
    pcap = Path(str(args.dump) + ".pcap")
    try:
        require_tools(args.dump, expected_path)
        expected = read_expected(expected_path)
        if not expected:
            raise CheckError(f"{expected_path} lists no frame")
        to_pcap(args.dump, pcap)
        problems = compare("scapy", decode_scapy(pcap), expected)
        problems += compare("tshark", decode_tshark(pcap), expected)
    except CheckError as error:
        print(f"pfc_rx_check: FAIL {error}")
        return 2
    print_problems("pfc_rx_check", problems)
    pfc = sum(1 for frame in expected if frame["opcode"] == PFC_OPCODE)
    pause = sum(1 for frame in expected if frame["opcode"] == PAUSE_OPCODE)
    summary = f"{len(expected)} frames, {pfc} PFC and {pause} PAUSE"
    if problems:
        print(f"pfc_rx_check: FAIL {len(problems)} mismatches, {summary}")
        return 1
    print(f"pfc_rx_check: PASS scapy and tshark read the frames as the test did, {summary}")
    return 0


if __name__ == "__main__":
    sys.exit(main())

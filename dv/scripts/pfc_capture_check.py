#!/usr/bin/env python3
"""Compare the PFC frames captured from the MAC models with the model's list, in Scapy and tshark."""

import argparse
import sys
from pathlib import Path

from pfc_pcap import CLASSES, CheckError, clock_of, print_problems, read_rows, require_tools, to_pcap, tshark_fields

PFC_DESTINATION = "01:80:c2:00:00:01"
SOURCE_PREFIX = "02:00:00:00:00:"
MAC_CONTROL_TYPE = 0x8808
PFC_OPCODE = 0x0101
FRAME_BYTES = 60


def read_expected(path):
    frames = []
    for fields in read_rows(path, 3 + CLASSES):
        frames.append(
            {
                "clock": int(fields[0]),
                "port": int(fields[1]),
                "cev": int(fields[2], 16),
                "times": [int(value) for value in fields[3:]],
            }
        )
    return frames


def port_of(source):
    source = source.lower()
    if not source.startswith(SOURCE_PREFIX):
        raise CheckError(f"source address {source} is not a port address")
    return int(source[len(SOURCE_PREFIX):], 16)


def decode_scapy(pcap):
    from scapy.contrib.mac_control import MACControlClassBasedFlowControl
    from scapy.layers.l2 import Ether
    from scapy.utils import rdpcap

    frames = []
    for index, packet in enumerate(rdpcap(str(pcap)), 1):
        if not packet.haslayer(Ether):
            raise CheckError(f"scapy: frame {index} is not Ethernet")
        ether = packet[Ether]
        frame = {
            "index": index,
            "length": len(packet),
            "clock": clock_of(packet.time),
            "destination": ether.dst.lower(),
            "source": ether.src.lower(),
            "type": ether.type,
        }
        if packet.haslayer(MACControlClassBasedFlowControl):
            pfc = packet[MACControlClassBasedFlowControl]
            frame["opcode"] = pfc._op_code
            frame["cev"] = sum(getattr(pfc, f"c{i}_enabled") << i for i in range(CLASSES))
            frame["cev_high"] = pfc._reserved
            frame["times"] = [getattr(pfc, f"c{i}_pause_time") for i in range(CLASSES)]
        else:
            frame["opcode"] = None
        frames.append(frame)
    return frames


def decode_tshark(pcap):
    fields = ["frame.time_epoch", "frame.len", "eth.dst", "eth.src", "eth.type", "macc.opcode",
              "macc.cbfc.enbv"]
    fields += [f"macc.cbfc.pause_time.c{i}" for i in range(CLASSES)]
    frames = []
    for index, values in enumerate(tshark_fields(pcap, fields), 1):
        try:
            enbv = int(values[6], 16) if values[6] else None
            frame = {
                "index": index,
                "length": int(values[1]),
                "clock": clock_of(values[0]),
                "destination": values[2].lower(),
                "source": values[3].lower(),
                "type": int(values[4], 16),
                "opcode": int(values[5], 16) if values[5] else None,
            }
            if enbv is not None:
                frame["cev"] = enbv & 0xFF
                frame["cev_high"] = enbv >> 8
                frame["times"] = [int(value) for value in values[7:]]
        except ValueError as error:
            raise CheckError(f"tshark: cannot parse frame {index}: '{','.join(values)}' ({error})")
        frames.append(frame)
    return frames


def compare(decoder, frames, expected):
    problems = []
    if len(frames) != len(expected):
        problems.append(f"{decoder}: {len(frames)} frames in the capture, {len(expected)} expected")
    for frame, want in zip(frames, expected):
        where = f"{decoder}: frame {frame['index']} (expected clock {want['clock']} port {want['port']})"
        if frame["length"] != FRAME_BYTES:
            problems.append(f"{where}: length {frame['length']}, expected {FRAME_BYTES}")
        if frame["destination"] != PFC_DESTINATION:
            problems.append(f"{where}: destination {frame['destination']}")
        if frame["type"] != MAC_CONTROL_TYPE:
            problems.append(f"{where}: EtherType 0x{frame['type']:04x}")
        if frame["opcode"] != PFC_OPCODE:
            problems.append(f"{where}: not decoded as a PFC frame (opcode {frame['opcode']})")
            continue
        try:
            port = port_of(frame["source"])
        except CheckError as error:
            problems.append(f"{where}: {error}")
            port = None
        if frame["clock"] != want["clock"] or port != want["port"]:
            problems.append(f"{where}: taken at clock {frame['clock']} on port {port}")
        if frame["cev_high"] != 0:
            problems.append(f"{where}: class-enable vector high byte 0x{frame['cev_high']:02x}")
        if frame["cev"] != want["cev"]:
            problems.append(f"{where}: class-enable vector 0x{frame['cev']:02x}, expected 0x{want['cev']:02x}")
        if frame["times"] != want["times"]:
            problems.append(f"{where}: times {frame['times']}, expected {want['times']}")
    return problems


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("dump", type=Path, help="text2pcap hex dump written by the testbench")
    parser.add_argument("--expected", type=Path, help="expected frame list (default: DUMP.expected)")
    parser.add_argument("--pcap", type=Path, help="pcap to write (default: DUMP with suffix .pcap)")
    args = parser.parse_args()
    expected_path = args.expected or Path(str(args.dump) + ".expected")
    pcap = args.pcap or args.dump.with_suffix(".pcap")

    try:
        require_tools(args.dump, expected_path)

        expected = read_expected(expected_path)
        if not expected:
            raise CheckError(f"{expected_path} lists no frame")

        to_pcap(args.dump, pcap)
        problems = compare("scapy", decode_scapy(pcap), expected)
        problems += compare("tshark", decode_tshark(pcap), expected)
    except CheckError as error:
        print(f"pfc_capture_check: FAIL {error}")
        return 2

    print_problems("pfc_capture_check", problems)
    ports = sorted({frame["port"] for frame in expected})
    xoff = sum(1 for frame in expected for i in range(CLASSES) if frame["cev"] >> i & 1 and frame["times"][i])
    xon = sum(1 for frame in expected for i in range(CLASSES) if frame["cev"] >> i & 1 and not frame["times"][i])
    summary = (f"{len(expected)} frames on ports {','.join(map(str, ports))}, "
               f"{xoff} XOFF and {xon} XON classes, clocks {expected[0]['clock']} to {expected[-1]['clock']}")
    if problems:
        print(f"pfc_capture_check: FAIL {len(problems)} mismatches, {summary}")
        return 1
    print(f"pfc_capture_check: PASS scapy and tshark decode match the model, {summary}")
    return 0


if __name__ == "__main__":
    sys.exit(main())

"""Helpers shared by the PFC capture checks: expected lists, clock stamps, text2pcap and tshark."""

import shutil
import subprocess
import sys
from decimal import Decimal

CLASSES = 8
MAX_REPORTED = 20


class CheckError(Exception):
    pass


def read_rows(path, width):
    """Split every line of an expected list into its fields, skipping blanks and comments."""
    rows = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        fields = line.split()
        if len(fields) != width:
            raise CheckError(f"{path}:{number}: cannot parse '{line}'")
        rows.append(fields)
    return rows


def clock_of(seconds):
    # the capture stamps clock n at n microseconds
    return int((Decimal(seconds) * 1000000).to_integral_value())


def require_tools(*paths):
    missing = [tool for tool in ("text2pcap", "tshark") if shutil.which(tool) is None]
    if missing:
        raise CheckError(f"{' and '.join(missing)} not found (Debian packages tshark and wireshark-common)")
    try:
        import scapy  # noqa: F401
    except ImportError:
        raise CheckError("the Python package scapy is not installed for " + sys.executable)
    for path in paths:
        if not path.is_file():
            raise CheckError(f"{path} is missing")


def to_pcap(dump, pcap):
    result = subprocess.run(
        [shutil.which("text2pcap"), "-q", "-F", "pcap", "-t", "ISO", str(dump), str(pcap)],
        capture_output=True,
        text=True,
    )
    if result.returncode != 0 or not pcap.is_file():
        raise CheckError(f"text2pcap exited {result.returncode}: {result.stderr.strip()}")


def tshark_fields(pcap, fields):
    """Every frame of the pcap as a list of the named fields' values, empty where absent."""
    command = [shutil.which("tshark"), "-n", "-r", str(pcap), "-T", "fields", "-E", "separator=,"]
    for field in fields:
        command += ["-e", field]
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0:
        raise CheckError(f"tshark exited {result.returncode}: {result.stderr.strip()}")
    frames = []
    for index, line in enumerate(result.stdout.splitlines(), 1):
        values = line.split(",")
        if len(values) != len(fields):
            raise CheckError(f"tshark: cannot parse frame {index}: '{line}'")
        frames.append(values)
    return frames


def print_problems(prefix, problems):
    for problem in problems[:MAX_REPORTED]:
        print(f"{prefix}: {problem}")
    if len(problems) > MAX_REPORTED:
        print(f"{prefix}: {len(problems) - MAX_REPORTED} more mismatches")

#!/usr/bin/env bash
# Decode the egress captures of a test run with tshark
set -u
folder=${1:?usage: pcap_check.sh FOLDER}
command -v tshark > /dev/null || { echo "pcap_check: tshark not found"; exit 1; }
exec /usr/bin/python3 "$(dirname "$0")/pcap_check.py" "$folder"

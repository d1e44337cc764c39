#!/bin/sh
# usage: dv/top/check_pcap.sh CAPTURE...

if ! command -v tshark >/dev/null 2>&1; then
  echo "check_pcap: tshark not found" >&2
  exit 1
fi
if [ "$#" -eq 0 ]; then
  echo "check_pcap: no capture given" >&2
  exit 1
fi

options="-n -o ip.check_checksum:TRUE -o udp.check_checksum:TRUE"
bad_filter='ip.checksum.status == "Bad" || udp.checksum.status == "Bad" || _ws.malformed || _ws.expert.severity == "Error"'
status=0
for capture in "$@"; do
  if [ ! -r "$capture" ]; then
    echo "$capture: missing"
    status=1
    continue
  fi

  # one line a frame, its number and its udp checksum status, where 1 is good
  if ! checks=$(tshark $options -r "$capture" -T fields -e frame.number -e udp.checksum.status 2>/dev/null); then
    echo "$capture: tshark cannot read it"
    status=1
    continue
  fi
  frames=$(printf '%s' "$checks" | grep -c '^[0-9]')
  good=$(printf '%s\n' "$checks" | grep -c '	1\(,1\)*$')
  bad=$(tshark $options -r "$capture" -Y "$bad_filter" 2>/dev/null)
  if [ -n "$bad" ]; then
    echo "$capture: bad frames"
    echo "$bad"
    status=1
  else
    echo "$capture: $frames frames, $good with a valid udp checksum"
  fi
done
exit $status

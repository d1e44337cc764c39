#!/bin/sh
# usage: dv/top/check_pcap.sh CAPTURE...

for tool in tshark mergecap; do
  if ! command -v $tool >/dev/null 2>&1; then
    echo "check_pcap: $tool not found" >&2
    exit 1
  fi
done
if [ "$#" -eq 0 ]; then
  echo "check_pcap: no capture given" >&2
  exit 1
fi

options="-n -o ip.check_checksum:TRUE -o udp.check_checksum:TRUE"
bad_filter='ip.checksum.status == "Bad" || udp.checksum.status == "Bad" || _ws.malformed || _ws.expert.severity == "Error"'
status=0
count=0
readable=""
for capture in "$@"; do
  if [ ! -r "$capture" ]; then
    echo "$capture: missing"
    status=1
  else
    readable="$readable $capture"
  fi
done
[ -n "$readable" ] || exit 1

merged=$(mktemp) || exit 1
trap 'rm -f "$merged"' EXIT

# The captures are read in one pass, because starting tshark costs more than reading most of
# them. Merged without joining interfaces, each capture keeps its own, so a frame's interface
# number is its capture's place in the list. mergecap only warns about a capture cut short, so
# any message of it fails the check.
if ! merge_errors=$(mergecap -I none -a -F pcapng -w "$merged" $readable 2>&1) || [ -n "$merge_errors" ]; then
  printf '%s\n' "$merge_errors"
  echo "check_pcap: the captures cannot be read"
  exit 1
fi

quote() {
  printf '%s' "$1" | sed 's/"/\\"/g'
}
# per frame: capture, a test that always holds (empty where tshark cannot evaluate tests), the
# bad-frame test (empty when the frame is good) and the udp checksum status
columns="\"Capture\",\"%Cus:frame.interface_id\",\"Read\",\"%Cus:frame.number >= 1\""
columns="$columns,\"Bad\",\"%Cus:$(quote "$bad_filter")\",\"Udp\",\"%Cus:udp.checksum.status\""
if ! lines=$(tshark $options -o "gui.column.format:$columns" -r "$merged" -T tabs 2>/dev/null); then
  echo "check_pcap: tshark cannot read the captures:$readable"
  exit 1
fi

# per capture: place, frames, frames with every udp checksum good, bad frames, lines not understood
summary=$(printf '%s\n' "$lines" | awk -F '\t' -v captures="$(echo $readable | wc -w)" '
  NF == 0 { next }
  NF != 4 || $1 !~ /^[0-9]+$/ || $1 >= captures || $2 == "" { broken++; next }
  { frames[$1]++ }
  $3 != "" { bad[$1]++; next }
  $4 ~ /^Good(,Good)*$/ { good[$1]++ }
  END {
    for (i = 0; i < captures; i++) printf "%d %d %d %d %d\n", i, frames[i], good[i], bad[i], broken
  }')
for capture in $readable; do
  set -- $(printf '%s\n' "$summary" | awk -v i=$count '$1 == i')
  count=$((count + 1))
  if [ "$#" -ne 5 ] || [ "$5" -ne 0 ]; then
    echo "$capture: tshark output not understood"
    status=1
  elif [ "$4" -ne 0 ]; then
    echo "$capture: $4 bad frames"
    tshark $options -r "$capture" -Y "$bad_filter" 2>/dev/null
    status=1
  else
    echo "$capture: $2 frames, $3 with a valid udp checksum"
  fi
done
exit $status

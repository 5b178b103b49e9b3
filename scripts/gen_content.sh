#!/usr/bin/env bash
# Test input from ffmpeg's lavfi sources: gen_content.sh CASE OUT.nv12
set -euo pipefail
if [ $# -ne 2 ]; then
  echo "usage: $0 CASE OUT.nv12" >&2
  exit 2
fi
case_file=$1
out=$2

value() {
  sed -e 's/#.*//' "$case_file" | awk -v key="$1" '$1 == key { $1 = ""; sub(/^ +/, ""); print; exit }'
}

width=$(value width)
height=$(value height)
frames=$(value frames)
source=$(value source)
fps_num=$(value fps_num)
fps_den=$(value fps_den)
: "${fps_num:=30}" "${fps_den:=1}" "${source:=testsrc2}"
if [ -z "$width" ] || [ -z "$height" ] || [ -z "$frames" ]; then
  echo "$case_file: width, height and frames are required" >&2
  exit 1
fi

# The first source of the graph gets the picture size and rate unless it names a size itself
head=${source%%,*}
tail=
[ "$head" != "$source" ] && tail=,${source#*,}
if ! [[ $head =~ (^|[=:])(s|size)= ]]; then
  if [[ $head == *=* ]]; then
    head="$head:size=${width}x${height}:rate=${fps_num}/${fps_den}"
  else
    head="$head=size=${width}x${height}:rate=${fps_num}/${fps_den}"
  fi
fi

ffmpeg -nostdin -v error -f lavfi -i "$head$tail" -frames:v "$frames" -pix_fmt nv12 \
  -f rawvideo -y "$out"

# The encoder and the model both need every picture in full
expected=$((width * height * 3 / 2 * frames))
actual=$(stat -c %s "$out")
if [ "$actual" -ne "$expected" ]; then
  echo "$out: $actual bytes, expected $expected" >&2
  exit 1
fi

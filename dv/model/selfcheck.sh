#!/bin/sh
# Reference model against ffmpeg's decoder: decoded output must equal the model's
# reconstruction, cropped to the picture size, byte for byte.
# Usage: dv/model/selfcheck.sh [BUILD] [selfcheck | hd | uhd [RATE...]] (run from the repository root)
set -u

build=${1:-build/model}
group=${2:-selfcheck}
model=$build/model/kul_model
work=$build/selfcheck
status=0

if [ ! -x "$model" ]; then
  echo "selfcheck: $model not found, run make model BUILD=$build first" >&2
  exit 1
fi
if ! command -v ffmpeg >/dev/null 2>&1; then
  echo "selfcheck: ffmpeg not found" >&2
  exit 1
fi
mkdir -p "$work"

# The stream checker recomputes the CPB, the buffering periods and the rate windows from the bytes
checker=$work/kul_stream_check
if ! gcc -O2 -Wall -Wextra -std=gnu11 -o "$checker" dv/tb/kul_stream_check.c; then
  echo "selfcheck: cannot build the stream checker" >&2
  exit 1
fi

# One case: name, lavfi source, width, height, frames, then extra case lines
check() {
  name=$1
  source=$2
  width=$3
  height=$4
  frames=$5
  shift 5
  dir=$work/$name
  rm -rf "$dir"
  mkdir -p "$dir/out"

  {
    echo "width $width"
    echo "height $height"
    echo "frames $frames"
    echo "source $source"
    for line in "$@"; do echo "$line"; done
  } > "$dir/case.txt"

  if [ -n "${input:-}" ]; then
    ln -s "$input" "$dir/input.nv12"
  elif ! ffmpeg -nostdin -v error -y -f lavfi -i "$source" -frames:v "$frames" \
      -s "${width}x${height}" -pix_fmt nv12 -f rawvideo "$dir/input.nv12"; then
    echo "TEST $name FAIL (source)"
    status=1
    return
  fi
  if ! "$model" "$dir/case.txt" "$dir/input.nv12" "$dir/out" 2> "$dir/model.log"; then
    echo "TEST $name FAIL (model)"
    status=1
    return
  fi

  coded_w=$(( (width + 15) / 16 * 16 ))
  coded_h=$(( (height + 15) / 16 * 16 ))
  ffmpeg -nostdin -v error -y -f rawvideo -pix_fmt yuv420p -s "${coded_w}x${coded_h}" \
    -i "$dir/out/recon.yuv" -vf "crop=$width:$height:0:0" -f rawvideo -pix_fmt yuv420p \
    "$dir/recon_crop.yuv" 2> "$dir/crop.log"
  ffmpeg -nostdin -v error -y -i "$dir/out/stream.264" -f rawvideo -pix_fmt yuv420p \
    "$dir/decoded.yuv" 2> "$dir/decode.log"

  expected=$(( width * height * 3 / 2 * frames ))
  got=$(wc -c < "$dir/decoded.yuv" 2>/dev/null || echo 0)
  if [ -s "$dir/decode.log" ]; then
    echo "TEST $name FAIL (decoder: $(head -1 "$dir/decode.log"))"
    status=1
  elif [ "$got" -ne "$expected" ]; then
    echo "TEST $name FAIL (decoded $got bytes, expected $expected)"
    status=1
  elif ! cmp -s "$dir/decoded.yuv" "$dir/recon_crop.yuv"; then
    echo "TEST $name FAIL (reconstruction differs: $(cmp "$dir/decoded.yuv" "$dir/recon_crop.yuv" | head -1))"
    status=1
  elif grep -qx "rc 1" "$dir/case.txt" &&
      ! "$checker" "$dir/case.txt" "$dir/out/stream.264" > "$dir/check.log" 2>&1; then
    echo "TEST $name FAIL (stream check: $(grep -m 1 '^FAIL' "$dir/check.log"))"
    status=1
  else
    echo "TEST $name PASS"
  fi
}

# A case also fails when its model log lacks an event that it exists for
expect() {
  name=$1
  pattern=$2
  if ! grep -Eq "$pattern" "$work/$name/model.log" 2>/dev/null; then
    echo "TEST ${name}_events FAIL (no line matching: $pattern)"
    status=1
  fi
}

# 1920x1080 coded as 1088 rows, 60 pictures of a pan at 20 Mbit/s with a half-second CPB,
# checked over both 30-picture windows. It takes minutes, so it runs alone with the group hd.
if [ "$group" = hd ]; then
  hd_pan="testsrc2=size=2400x1300:rate=30,crop=1920:1080:'n*7':'n*3'"
  check hd_20m "$hd_pan" 1920 1080 60 "rc 1" "bitrate 20000000" "cpb_size 10000000" "qp 26" \
    "rate_target 3"
  exit $status
fi

# 3840x2160 over 60 pictures at 1, 20 and 100 Mbit/s, two contents: a pan, and the same pan
# cut at picture 20 to a zooming fractal. The 1 Mbit/s CPB is the smallest round size above
# the IDR command limit at this picture size (3 * (16 * 32400 + 1024) bits). Each run takes
# tens of minutes, so the group runs alone, and arguments pick contents (pan, cut) or rates.
if [ "$group" = uhd ]; then
  shift 2
  contents=""
  rates=""
  for argument in "$@"; do
    case $argument in
      pan | cut) contents="$contents $argument" ;;
      *) rates="$rates $argument" ;;
    esac
  done
  [ -n "$contents" ] || contents="pan cut"
  [ -n "$rates" ] || rates="1000000 20000000 100000000"
  uhd_pan="testsrc2=size=4800x2600:rate=30,crop=3840:2160:'n*7':'n*3'"
  uhd_cut="$uhd_pan,trim=end_frame=20[a];mandelbrot=size=3840x2160:rate=30[b];[a][b]concat=n=2"
  for content in $contents; do
    eval "source=\$uhd_$content"
    input=$(cd "$work" && pwd)/uhd_$content.nv12
    if ! ffmpeg -nostdin -v error -y -f lavfi -i "$source" -frames:v 60 -pix_fmt nv12 \
        -f rawvideo "$input"; then
      echo "TEST uhd_$content FAIL (source)"
      status=1
      continue
    fi
    for rate in $rates; do
      cpb=$((rate / 2))
      [ "$rate" -le 2000000 ] && cpb=1600000
      name=uhd_${content}_$rate
      check "$name" "$source" 3840 2160 60 "rc 1" "bitrate $rate" "cpb_size $cpb" \
        "qp 26" "rate_target 3"
      grep -h '^rate:' "$work/$name/check.log" 2>/dev/null | sed "s/^/  $name: /"
      rm -f "$work/$name/decoded.yuv" "$work/$name/recon_crop.yuv" "$work/$name/out/recon.yuv"
    done
    rm -f "$input"
  done
  exit $status
fi

size=176x144
testsrc="testsrc2=size=$size:rate=30"
mandel="mandelbrot=size=$size:rate=30"
pan="testsrc2=size=352x288:rate=30,crop=176:144:x='20+t*75':y='10+t*35'"
noise="nullsrc=size=$size:rate=30,geq=lum='random(1)*255':cb='random(2)*255':cr='random(3)*255'"
still="smptehdbars=size=$size:rate=30"
patch="testsrc2=size=$size:rate=30,geq=lum='if(eq(mod(floor(X/16)+floor(Y/16)+floor(T*30),3),0),random(1)*255,p(X,Y))':cb='p(X,Y)':cr='p(X,Y)'"

# QP sweep over the content, I and P pictures
for qp in 0 10 22 30 40 51; do
  check "testsrc_qp$qp" "$testsrc" 176 144 4 "qp $qp"
  check "mandel_qp$qp" "$mandel" 176 144 4 "qp $qp"
  check "pan_qp$qp" "$pan" 176 144 4 "qp $qp"
  check "noise_qp$qp" "$noise" 176 144 3 "qp $qp"
  check "still_qp$qp" "$still" 176 144 3 "qp $qp"
done

# I_PCM beside coded macroblocks on every side
check pcm_patch_qp4 "$patch" 176 144 4 "qp 4"
check pcm_patch_qp12 "$patch" 176 144 4 "qp 12"

# Rate control
check rc_testsrc_320k "$testsrc" 176 144 12 "rc 1" "bitrate 320000" "cpb_size 320000" "qp 30"
check rc_pan_1m "$pan" 176 144 12 "rc 1" "bitrate 1000000" "cpb_size 500000" "qp 26"
check rc_noise_2m "$noise" 176 144 6 "rc 1" "bitrate 2000000" "cpb_size 1000000" "qp 20"
check rc_still_96k "$still" 176 144 12 "rc 1" "bitrate 96000" "cpb_size 200000" "qp 40" \
  "qp_min 10" "qp_max 45" "qp_step 2"
check rc_filler "$still" 176 144 10 "rc 1" "bitrate 2000000" "cpb_size 200000" "qp 30"
check rc_idr "$mandel" 176 144 9 "rc 1" "bitrate 512000" "cpb_size 400000" "idr_period 4"
# Intra build at the smallest CPB that an IDR command accepts. The first access unit takes
# the whole fullness, so the HRD finds an initial removal delay that is rounded down.
check rc_cpb_bound_intra "$testsrc" 176 144 3 "intra_only 1" "rc 1" "bitrate 245760" \
  "cpb_size 13968" "qp 26"

# Cropping and narrow pictures
check crop_176x136 "$testsrc" 176 136 3 "qp 28"
check crop_170x130 "$pan" 170 130 3 "qp 24"
check width_1mb "testsrc2=size=16x64:rate=30" 16 64 4 "qp 26"
check width_2mb "$pan" 32 48 4 "qp 20"
check width_3mb "$mandel" 48 32 4 "qp 32"
check width_1mb_crop "testsrc2=size=16x40:rate=30" 16 40 3 "qp 22"
check width_3mb_crop "$pan" 40 40 3 "qp 18"

# Slices, deblocking controls and chroma offset
check slices_600 "$testsrc" 176 144 3 "qp 22" "slice_max 600"
check slices_300_noise "$noise" 176 144 2 "qp 30" "slice_max 500"
check deblock_off "$pan" 176 144 3 "qp 36" "deblock_disable 1"
check deblock_offsets "$pan" 176 144 3 "qp 36" "alpha_div2 6" "beta_div2 -3"
check deblock_offsets_neg "$mandel" 176 144 3 "qp 44" "alpha_div2 -6" "beta_div2 6"
check chroma_offset "$testsrc" 176 144 3 "qp 30" "chroma_qp_offset -7"
check chroma_offset_pos "$mandel" 176 144 3 "qp 40" "chroma_qp_offset 12"
check intra_rows "$mandel" 176 144 3 "qp 24" "idr_period 1" "row_slices 1"
check intra_rows_2mb "$testsrc" 32 64 3 "qp 30" "idr_period 1" "row_slices 1"
check idr_every_2 "$pan" 176 144 5 "qp 26" "idr_period 2"

# Slice limits with early closes and restarts after skip runs
bars_patch="smptebars=size=$size:rate=30,geq=lum='if(eq(mod(floor(X/16)*7+floor(Y/16)*3+N,11),0),random(1)*255,p(X,Y))':cb='p(X,Y)':cr='p(X,Y)'"
check slices_640_patch "$bars_patch" 176 144 4 "qp 16" "slice_max 640"
check slices_1000_patch "$bars_patch" 176 144 4 "qp 22" "slice_max 1000"
check slices_700_rc "$pan" 176 144 6 "slice_max 700" "rc 1" "bitrate 1000000" \
  "cpb_size 500000" "qp 24"

# CPB guard: forced P_Skip and forced Intra16x16 after a scene cut, and a CPB at the limit
cut="smptebars=size=$size:rate=30,geq=lum='if(lt(N,2),p(X,Y),random(1)*255)':cb='if(lt(N,2),p(X,Y),random(2)*255)':cr='if(lt(N,2),p(X,Y),random(3)*255)'"
check cpb_forced_cut "$cut" 176 144 6 "idr_period 4" "rc 1" "bitrate 128000" \
  "cpb_size 200000" "qp 30"
check cpb_forced_limit "$testsrc" 176 144 4 "rc 1" "bitrate 64000" "cpb_size 7824" "qp 30"
check cpb_forced_slices "$cut" 176 144 5 "rc 1" "bitrate 128000" "cpb_size 160000" \
  "qp 24" "slice_max 800"
check cpb_forced_slices_640 "$cut" 176 144 5 "rc 1" "bitrate 128000" "cpb_size 40000" \
  "qp 12" "slice_max 640"

# Intra macroblocks in P pictures: a scene cut, and noise cells in a pan beside inter and
# skipped macroblocks, also at one and two macroblocks wide and at the QP limits
pcut="testsrc2=size=$size:rate=30,trim=end_frame=1[a];mandelbrot=size=$size:rate=30[b];[a][b]concat=n=2"
cells="testsrc2=size=352x288:rate=30,crop=176:144:'n*2':0,format=yuv420p,geq=lum='if(eq(mod(floor(X/16)*7+floor(Y/16)*3+N,11),0),random(1)*255,p(X,Y))':cb='p(X,Y)':cr='p(X,Y)'"
check p_intra_cut "$pcut" 176 144 3 "qp 26"
check p_intra_cells "$cells" 176 144 4 "qp 26"
check p_intra_cells_qp0 "$cells" 176 144 3 "qp 0"
check p_intra_cells_qp51 "$cells" 176 144 3 "qp 51"
check p_intra_cells_1mb "testsrc2=size=352x288:rate=30,crop=16:96:'n*2':0,format=yuv420p,geq=lum='if(eq(mod(floor(Y/16)*3+N,5),0),random(1)*255,p(X,Y))':cb='p(X,Y)':cr='p(X,Y)'" 16 96 4 "qp 26"
check p_intra_cells_2mb "testsrc2=size=352x288:rate=30,crop=32:96:'n*2':0,format=yuv420p,geq=lum='if(eq(mod(floor(X/16)*7+floor(Y/16)*3+N,11),0),random(1)*255,p(X,Y))':cb='p(X,Y)':cr='p(X,Y)'" 32 96 5 "qp 26"

# Intra-only build
check intra_only_rc "$mandel" 176 144 4 "intra_only 1" "rc 1" "bitrate 2000000" \
  "cpb_size 400000" "qp 26"
check intra_only_2mb "$pan" 32 48 3 "intra_only 1" "qp 20"

expect slices_640_patch "\(P\) .* [1-9][0-9]* early closes \([1-9]"
expect slices_640_patch "\(P\) .* [1-9][0-9]* restarts \([1-9]"
expect slices_1000_patch "\(P\) .* [1-9][0-9]* restarts \([1-9]"
expect cpb_forced_cut "\(P\) .* forced from [1-9]"
expect cpb_forced_cut "\(I\) .* forced from [1-9]"
expect cpb_forced_slices_640 "\(P\) [2-9] slices, [1-9][0-9]* early closes .* forced from [1-9]"
expect cpb_forced_limit "picture 0 \(I\) .* forced from 0$"
expect intra_only_rc "picture 3 \(I\) 9 slices"

# Counts of intra macroblocks in P pictures and of the neighbour configurations whose
# misreading changes the stream
count() {
  name=$1
  pattern=$2
  if ! grep -Eq "$pattern" "$work/$name/out/counts.txt" 2>/dev/null; then
    echo "TEST ${name}_counts FAIL (no picture matching: $pattern)"
    status=1
  fi
}
count p_intra_cut "pic=1 type=P .* coded_intra=(9[0-9]) "
count p_intra_cells "type=P .* skip_b_intra=[1-9]"
count p_intra_cells "type=P .* c_intra_d=[1-9]"
count p_intra_cells "type=P .* skip_moved=[1-9]"
count p_intra_cells "type=P .* mvp_moved=[1-9]"
count p_intra_cells "type=P .* i4_left_inter_up0=[1-9]"
count p_intra_cells_qp0 "type=P .* pcm_from_intra=[1-9]"
count cpb_forced_cut "type=P .* forced_after_intra=[1-9]"
expect intra_only_2mb "picture 2 \(I\) 3 slices"

exit $status

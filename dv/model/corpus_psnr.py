#!/usr/bin/env python3
import argparse
import array
import math
import os
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
CASES = os.path.join(HERE, "..", "tests", "cases")
RGB_IMAGES = "testsrc2,smptebars,gradients,ramp,noise,grain,cellauto,text,glyphs,flat,mixed"
GEOMETRY = "slice_width=256,m=4,slice_height=16,pic_height=32"


def read_corpus(path):
    entries = {}
    with open(path) as f:
        for line in f:
            if not line.strip() or line.startswith("#"):
                continue
            name, size, pix_fmt, graph = line.rstrip("\n").split(None, 3)
            width, height = (int(v) for v in size.split("x"))
            entries[name] = (width, height, pix_fmt, graph)
    return entries


def make_frame(entry, path):
    width, height, pix_fmt, graph = entry
    if os.path.exists(path) and os.path.getsize(path) == width * height * 6:
        return
    subprocess.run(["ffmpeg", "-nostdin", "-v", "error", "-f", "lavfi", "-i", graph, "-frames:v", "1", "-pix_fmt",
                    pix_fmt, "-f", "rawvideo", "-y", path], check=True)
    if os.path.getsize(path) != width * height * 6:
        sys.exit(f"frame {path} has the wrong size")


# Packed samples at bpc bits, component 0 R or Y, tiled to the picture size as the testbench does
def load_picture(entry, path, width, height, bpc):
    image_width, image_height, pix_fmt, _ = entry
    raw = array.array("H")
    with open(path, "rb") as f:
        raw.frombytes(f.read())
    if sys.byteorder != "little":
        raw.byteswap()
    plane = image_width * image_height
    picture = array.array("H", bytes(2 * width * height * 3))
    for y in range(height):
        for x in range(width):
            pixel = (y % image_height) * image_width + x % image_width
            for c in range(3):
                value = raw[c * plane + pixel] if pix_fmt == "yuv444p16le" else raw[pixel * 3 + c]
                picture[(y * width + x) * 3 + c] = value >> (16 - bpc)
    return picture


# gbrp keeps its planes in the order G, B, R
def write_planar(path, picture, width, height, bpc, yuv):
    order = (0, 1, 2) if yuv else (1, 2, 0)
    out = bytearray()
    for c in order:
        samples = picture[c::3]
        if bpc > 8:
            out += array.array("H", samples).tobytes()
        else:
            out += array.array("B", samples).tobytes()
    with open(path, "wb") as f:
        f.write(out)


def ffmpeg_psnr(work, stem, decoded, source, width, height, bpc, yuv):
    base = "yuv444p" if yuv else "gbrp"
    fmt = base if bpc == 8 else f"{base}{bpc}le"
    size = f"{width}x{height}"
    dec_path = os.path.join(work, stem + "_dec.raw")
    src_path = os.path.join(work, stem + "_src.raw")
    stats = os.path.join(work, stem + "_psnr.txt")
    write_planar(dec_path, decoded, width, height, bpc, yuv)
    write_planar(src_path, source, width, height, bpc, yuv)
    subprocess.run(["ffmpeg", "-nostdin", "-v", "error", "-f", "rawvideo", "-pix_fmt", fmt, "-s", size, "-i", dec_path,
                    "-f", "rawvideo", "-pix_fmt", fmt, "-s", size, "-i", src_path, "-lavfi",
                    "psnr=stats_file=" + stats, "-f", "null", "-"], check=True)
    with open(stats) as f:
        text = f.readline()
    if "psnr_avg:" not in text:
        sys.exit(f"no psnr_avg in {stats}")
    value = text.split("psnr_avg:")[1].split()[0]
    return math.inf if value == "inf" else float(value)


def main():
    parser = argparse.ArgumentParser(description="PSNR of the model's decoding on the synthetic corpus")
    parser.add_argument("--model", default=os.path.join(HERE, "..", "..", "build", "model", "udc_model"))
    parser.add_argument("--work", default=os.path.join(HERE, "..", "..", "build", "corpus_psnr"))
    parser.add_argument("--cfg", default="", help="extra configuration keys of the model CLI, K=V,...")
    parser.add_argument("--images", default=RGB_IMAGES + ",testsrc2_yuv")
    args = parser.parse_args()

    os.makedirs(args.work, exist_ok=True)
    corpus = read_corpus(os.path.join(CASES, "corpus.txt"))
    results = []
    for name in args.images.split(","):
        yuv = corpus[name][2] == "yuv444p16le"
        cfg = ",".join(item for item in [GEOMETRY, "bpc=10,bpp16=128,impl=all", "ycbcr=1" if yuv else "", args.cfg]
                       if item)
        keys = dict(item.split("=", 1) for item in cfg.split(","))
        bpc = int(keys["bpc"])
        width = int(keys["m"]) * int(keys["slice_width"])
        height = int(keys["pic_height"])

        frame = os.path.join(args.work, name + ".raw")
        make_frame(corpus[name], frame)
        source = load_picture(corpus[name], frame, width, height, bpc)
        stem = os.path.join(args.work, name)
        with open(stem + "_in.raw", "wb") as f:
            f.write(source.tobytes())
        encode = subprocess.run([args.model, "encode", "--cfg", cfg, stem + "_in.raw", stem + ".bin"],
                                capture_output=True, text=True)
        if encode.returncode != 0:
            sys.exit(f"{name}: encode failed: {encode.stderr.strip()}")
        decode = subprocess.run([args.model, "decode", stem + ".bin", stem + "_out.raw"], capture_output=True,
                                text=True)
        if decode.returncode != 0:
            sys.exit(f"{name}: decode failed: {decode.stderr.strip()}")
        decoded = array.array("H")
        with open(stem + "_out.raw", "rb") as f:
            decoded.frombytes(f.read())
        psnr = ffmpeg_psnr(args.work, name, decoded, source, width, height, bpc, yuv)
        results.append((name, psnr))
        print(f"{name:14s} {psnr:6.2f} dB{' (below 40)' if psnr < 40 else ''}")

    finite = [p for _, p in results if not math.isinf(p)]
    mean = sum(finite) / len(finite) if finite else math.inf
    print(f"mean over {len(finite)} finite of {len(results)} frames: {mean:.2f} dB")


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
"""Converts between the plain text trace format and the memory image of ucs_trace, both as the
trace specification defines them ("Plain text trace format"). A malformed line stops the
conversion with its file name and line number and a non-zero exit status.
"""
import argparse
import re
import sys

# Fields of a text line, in order, with their syntax
FIELDS = (("run", r"[0-9]+"), ("frame_start", r"[01]"), ("data_in", r"[0-9a-fA-F]{8}"),
          ("route_swap", r"[01]"), ("ack_from_output", r"[0-9a-fA-F]"),
          ("data_out", r"[0-9a-fA-F]{8}"), ("ack_to_input", r"[0-9a-fA-F]"))
WORD = re.compile(r"[0-9a-fA-F]{24}")
VECTOR_W = 74
HEADER = "# run frame_start data_in  route_swap ack_from_output data_out ack_to_input"


def fail(path, number, message):
    sys.exit(f"{path}:{number}: {message}")


def text_to_image(src, dst, repeat_w):
    run_max = 1 << repeat_w
    words = []
    with open(src) as lines:
        for number, raw in enumerate(lines, 1):
            fields = raw.split("#", 1)[0].split()
            if not fields:
                continue
            if len(fields) != len(FIELDS):
                fail(src, number, f"{len(fields)} fields, {len(FIELDS)} expected")
            for (name, syntax), value in zip(FIELDS, fields):
                if not re.fullmatch(syntax, value):
                    fail(src, number, f"malformed {name} field '{value}'")
            run = int(fields[0])
            if run < 1:
                fail(src, number, "run below 1")
            frame_start, data_in, route_swap, ack_from, data_out, ack_to = fields[1:]
            vector = (int(data_in, 16) | int(data_out, 16) << 32 | int(frame_start) << 64
                      | int(route_swap) << 65 | int(ack_from, 16) << 66 | int(ack_to, 16) << 70)
            # a run longer than one entry holds becomes saturated entries and a last one
            while run > 0:
                part = min(run, run_max)
                words.append(f"{(part - 1) << VECTOR_W | vector:024x}")
                run -= part
    with open(dst, "w") as out:
        out.writelines(word + "\n" for word in words)


def image_to_text(src, dst, repeat_w):
    lines = [HEADER]
    with open(src) as image:
        for number, raw in enumerate(image, 1):
            text = raw.strip()
            if not WORD.fullmatch(text):
                fail(src, number, f"not a 24-digit hexadecimal word: '{text}'")
            word = int(text, 16)
            if word >> (VECTOR_W + repeat_w):
                fail(src, number, "bits set above the repeat count")
            lines.append(f"{(word >> VECTOR_W) + 1} {word >> 64 & 1} {word & 0xFFFFFFFF:08x} "
                         f"{word >> 65 & 1} {word >> 66 & 0xF:x} {word >> 32 & 0xFFFFFFFF:08x} "
                         f"{word >> 70 & 0xF:x}")
    with open(dst, "w") as out:
        out.writelines(line + "\n" for line in lines)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--repeat-w", type=int, default=22, help="REPEAT_W of the instance")
    parser.add_argument("direction", choices=("to-image", "to-text"))
    parser.add_argument("source")
    parser.add_argument("target")
    args = parser.parse_args()
    if not 1 <= args.repeat_w <= 22:
        sys.exit("--repeat-w must be 1 to 22")
    convert = text_to_image if args.direction == "to-image" else image_to_text
    convert(args.source, args.target, args.repeat_w)


if __name__ == "__main__":
    main()

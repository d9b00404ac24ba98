# Merged GDS check

import os
import re
import sys

import pya

gds_file = globals().get("gds_file", "")
top_name = globals().get("top_name", "")
allow_empty = globals().get("allow_empty", "")
out_file = globals().get("out_file", "")


def finish(line, ok):
    print("gds_check: " + line)
    with open(out_file, "w") as out:
        out.write(line + "\n")
    sys.exit(0 if ok else 1)


# Refuse a missing or empty file
if not os.path.isfile(gds_file) or os.path.getsize(gds_file) == 0:
    finish("gds missing", False)
size = os.path.getsize(gds_file)

# Read the layout and find the design's cell
layout = pya.Layout()
layout.read(gds_file)
top_cells = [cell.name for cell in layout.top_cells()]
if top_cells != [top_name]:
    finish("gds %s bytes %d top %s empty" % (os.path.basename(gds_file), size,
                                             ",".join(top_cells) or "none"), False)
top = layout.cell(top_name)

# Count the placed cells and the masters without shapes, fake macros aside
instances = 0
for instance in top.each_inst():
    instances += instance.size()
allowed = re.compile(allow_empty) if allow_empty else None
empty_masters = [cell.name for cell in layout.each_cell()
                 if cell.cell_index() != top.cell_index() and cell.is_empty()
                 and not (allowed and allowed.match(cell.name))]
box = top.dbbox()
ok = instances > 0 and not box.empty() and not empty_masters
finish("gds %s bytes %d top %s instances %d empty_masters %d width_um %.1f height_um %.1f"
       % (os.path.basename(gds_file), size, top_name, instances, len(empty_masters),
          box.width(), box.height()), ok)

#!/usr/bin/env python3
"""Drop the parameter lists of black-box instances from a Yosys netlist.

Every unit is a black box in the top netlist, and STA reads an instance
only by its ports.
"""

import re
import sys

text = open(sys.argv[1]).read()
text = re.sub(r"(\n\s*cl2_\w+) #\(.*?\n\s*\) (\S+\s+\()", r"\1 \2", text, flags=re.S)
open(sys.argv[2], "w").write(text)

# Port clock alignment

# Give the port clock the insertion delay of the clock tree
# The setting is kept in the design and followed at every later step. Each
# step sets it again, since it reads its constraints anew.
align_virtual_clocks -follow

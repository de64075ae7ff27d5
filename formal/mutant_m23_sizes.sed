# Pending-flow table of eight sets of two ways and 2-bit flow IDs for the M23 proof
s/\(localparam int PFT_ENTRIES = \)[0-9]*;/\116;/
s/\(localparam int PFT_WAYS = \)[0-9]*;/\12;/
s/\(localparam int FLOW_ID_W = \)[0-9]*;/\12;/

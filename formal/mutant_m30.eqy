# M30 against the AXI master
# The channel registers are the same on both sides, so they are boxed and compared at their pins
[gold]
read_slang --keep-hierarchy -D SYNTHESIS -I gold/rtl/pkg --top txd_axi_master gold/pkg/txd_pkg.sv gold/rtl/pkg/txd_regs_pkg.sv gold/rtl/lib/txd_pipe_reg.sv gold/rtl/lib/txd_rr_arb.sv gold/rtl/l2/txd_axi_master.sv
hierarchy -top txd_axi_master
blackbox txd_pipe_reg*
hierarchy -top txd_axi_master
prep -top txd_axi_master
flatten
memory_map
opt_clean

[gate]
read_slang --keep-hierarchy -D SYNTHESIS -I gate/rtl/pkg --top txd_axi_master gate/pkg/txd_pkg.sv gate/rtl/pkg/txd_regs_pkg.sv gate/rtl/lib/txd_pipe_reg.sv gate/rtl/lib/txd_rr_arb.sv gate/rtl/l2/txd_axi_master.sv
hierarchy -top txd_axi_master
blackbox txd_pipe_reg*
hierarchy -top txd_axi_master
prep -top txd_axi_master
flatten
memory_map
opt_clean

# Keep each wide path in one partition and the read tag table in eight, so
# that they do not split into hundreds of single-bit partitions
[collect *]
group /o_m_axi_wdata.*|o_m_axi_wstrb.*/
group /o_m_axi_araddr.*|o_m_axi_awaddr.*/
group /rd_line.*|rd_tag.*|grant_line.*|grant_tag.*/
group /rd_info_r\[(0|1|2|3|4|5|6|7|8|9|10|11|12|13|14|15)\]/
group /rd_info_r\[(16|17|18|19|20|21|22|23|24|25|26|27|28|29|30|31)\]/
group /rd_info_r\[(32|33|34|35|36|37|38|39|40|41|42|43|44|45|46|47)\]/
group /rd_info_r\[(48|49|50|51|52|53|54|55|56|57|58|59|60|61|62|63)\]/
group /rd_info_r\[(64|65|66|67|68|69|70|71|72|73|74|75|76|77|78|79)\]/
group /rd_info_r\[(80|81|82|83|84|85|86|87|88|89|90|91|92|93|94|95)\]/
group /rd_info_r\[(96|97|98|99|100|101|102|103|104|105|106|107|108|109|110|111)\]/
group /rd_info_r\[(112|113|114|115|116|117|118|119|120|121|122|123|124|125|126|127)\]/
group /wr_tag_r.*/

[strategy sat]
use sat
depth 5

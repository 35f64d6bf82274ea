// Head model: the suppressor's head driver with four marker bits

class bsu_hist_tb_head extends bsu_tb_head_driver;
  bsu_hist_tb_beat_list       list;
  logic                 [3:0] markers;

  function new(int head);
    super.new(head);
    list = new;
  endfunction

  function void load(bsu_hist_tb_beat_list list);
    this.list = list;
    start(list);
  endfunction

  function void drive(longint cycle);
    super.drive(cycle);
    markers = valid ? list.markers[index] : 'x;
  endfunction
endclass
